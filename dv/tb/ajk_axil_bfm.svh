// AXI4-Lite master for the register slave.

class ajk_axil_bfm;
  virtual ajk_axil_if vif;
  semaphore write_lock;
  semaphore read_lock;
  int max_delay;  // random wait before valid and ready, in cycles
  int last_write_cycles;  // address valid to response, of the last write

  function new(virtual ajk_axil_if vif);
    this.vif   = vif;
    write_lock = new(1);
    read_lock  = new(1);
    max_delay  = 2;
  endfunction

  function void idle();
    vif.awvalid = 0;
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.wvalid  = 0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.bready  = 0;
    vif.arvalid = 0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.rready  = 0;
  endfunction

  local task wait_cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  local function int pick_delay();
    return (max_delay > 0) ? $urandom_range(max_delay, 0) : 0;
  endfunction

  // The address and data channels start independently, and each holds until its handshake.
  task write(input bit [11:0] addr, input bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strb = 4'hF);
    int cycles;
    bit aw_done;
    bit w_done;
    int aw_wait;
    int w_wait;
    write_lock.get();
    aw_wait = pick_delay();
    w_wait  = pick_delay();
    cycles  = 0;
    aw_done = 0;
    w_done  = 0;
    while (!(aw_done && w_done)) begin
      vif.awvalid <= !aw_done && cycles >= aw_wait;
      vif.awaddr  <= addr;
      vif.awprot  <= 3'($urandom);
      vif.wvalid  <= !w_done && cycles >= w_wait;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      cycles++;
    end
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    resp = AJK_RESP_LOST;
    if (vif.rst_n) begin
      vif.bready <= (pick_delay() == 0);
      do begin
        @(posedge vif.clk);
        cycles++;
        if (!vif.bready) vif.bready <= (pick_delay() == 0);
      end while (!(vif.bvalid && vif.bready) && vif.rst_n);
      if (vif.rst_n) resp = vif.bresp;
    end
    vif.bready <= 0;
    last_write_cycles = cycles;
    write_lock.put();
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    read_lock.get();
    wait_cycles(pick_delay());
    vif.arvalid <= 1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'($urandom);
    do @(posedge vif.clk); while (!vif.arready && vif.rst_n);
    vif.arvalid <= 0;
    data = '0;
    resp = AJK_RESP_LOST;
    if (vif.rst_n) begin
      vif.rready <= (pick_delay() == 0);
      do begin
        @(posedge vif.clk);
        if (!vif.rready) vif.rready <= (pick_delay() == 0);
      end while (!(vif.rvalid && vif.rready) && vif.rst_n);
      if (vif.rst_n) begin
        data = vif.rdata;
        resp = vif.rresp;
      end
    end
    vif.rready <= 0;
    read_lock.put();
  endtask
endclass
