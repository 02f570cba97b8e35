// Syndrome stream driver and the monitors of the two output streams.

typedef class ajk_scoreboard;

class ajk_synd_driver;
  virtual ajk_axis_if vif;
  virtual ajk_clk_if clk_if;
  ajk_scoreboard sb;
  int gap_pct;  // chance of an idle cycle before a beat
  semaphore lock;

  function new(virtual ajk_axis_if vif, virtual ajk_clk_if clk_if, ajk_scoreboard sb);
    this.vif = vif;
    this.clk_if = clk_if;
    this.sb = sb;
    gap_pct = 20;
    lock = new(1);
  endfunction

  function void idle();
    vif.tvalid = 0;
    vif.tdata  = '0;
    vif.tuser  = '0;
    vif.tlast  = 0;
  endfunction

  // Sends one packet. Returns 1 when its last beat was taken, 0 when a reset lost it. With
  // hold_beat >= 0 the driver stops after that beat, until release_hold is set.
  bit release_hold;

  task send(input ajk_job job, output bit accepted, input int hold_beat = -1,
            input bit no_gaps = 0);
    int n;
    lock.get();
    accepted = 0;
    n = 0;
    job.stall_cycles = 0;
    while (n < job.data.size()) begin
      if (!no_gaps) begin
        while ($urandom_range(
            99, 0
        ) < gap_pct) begin
          @(posedge vif.clk);
          if (!vif.rst_n) break;
        end
      end
      if (!vif.rst_n) break;
      vif.tvalid <= 1;
      vif.tdata  <= job.data[n];
      vif.tuser  <= (n == 0) ? job.tag : 8'($urandom);
      vif.tlast  <= (n == job.data.size() - 1);
      @(posedge vif.clk);
      while (!vif.tready && vif.rst_n) begin
        job.stall_cycles++;
        @(posedge vif.clk);
      end
      if (!vif.rst_n) break;
      if (n == 0) job.first_beat_cycle = clk_if.cycle;
      if (n == job.data.size() - 1) begin
        job.last_beat_cycle = clk_if.cycle;
        accepted = 1;
        sb.expect_job(job);
      end
      vif.tvalid <= 0;
      vif.tdata  <= {$urandom, $urandom};
      vif.tuser  <= 8'($urandom);
      vif.tlast  <= 0;
      if (n == hold_beat) begin
        release_hold = 0;
        while (!release_hold && vif.rst_n) @(posedge vif.clk);
        if (!vif.rst_n) break;
      end
      n++;
    end
    vif.tvalid <= 0;
    vif.tlast  <= 0;
    // A packet lost to reset still takes a cycle, so that a sender loop never spins in zero
    // time while rst_n is low.
    if (!accepted) @(posedge vif.clk);
    lock.put();
  endtask
endclass

class ajk_stream_monitor;
  string name;
  bit is_soft;
  virtual ajk_axis_if vif;
  virtual ajk_clk_if clk_if;
  ajk_scoreboard sb;
  int ready_pct;  // chance of tready in a cycle
  bit hold;  // tready held low
  int packets;

  function new(string name, bit is_soft, virtual ajk_axis_if vif, virtual ajk_clk_if clk_if,
               ajk_scoreboard sb);
    this.name = name;
    this.is_soft = is_soft;
    this.vif = vif;
    this.clk_if = clk_if;
    this.sb = sb;
    ready_pct = 70;
    hold = 0;
  endfunction

  task run();
    bit [63:0] beats[$];
    bit [ 7:0] users[$];
    vif.tready <= 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        beats.delete();
        users.delete();
      end else begin
        // A result is offered from the first cycle its status beat is valid.
        if (!is_soft && vif.tvalid && beats.size() == 0 && sb.res_queue.size() > 0 &&
            sb.res_queue[0].offered_cycle == 0)
          sb.res_queue[0].offered_cycle = clk_if.cycle;
        if (vif.tvalid && vif.tready) begin
          beats.push_back(vif.tdata);
          users.push_back(vif.tuser);
          if (vif.tlast) begin
            packets++;
            sb.packet_done(is_soft, beats, users, clk_if.cycle);
            beats.delete();
            users.delete();
          end
        end
      end
      vif.tready <= !hold && ($urandom_range(99, 0) < ready_pct);
    end
  endtask
endclass
