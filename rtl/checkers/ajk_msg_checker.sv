// Assertions bound into the message unit.

module ajk_msg_checker #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1,
    parameter integer CLU_ENGINES    = 3,
    parameter integer ENGINES        = (CLUSTER_ENABLE != 0) ? CLU_ENGINES : 1,
    parameter integer PLANES         = (CLUSTER_ENABLE != 0) ? 2 * CLU_ENGINES : 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       seq_rd_valid,
    input logic                       seq_rd_first_iter,
    input logic [      ENGINES*8-1:0] seq_rd_entry,
    input logic [        ENGINES-1:0] seq_rd_engine_en,
    input logic [               35:0] seq_rd_tag,
    input logic                       seq_bank,
    input logic                       vnu_wr_valid,
    input logic [      ENGINES*8-1:0] vnu_wr_entry,
    input logic [         PLANES-1:0] vnu_wr_plane_en,
    input logic                       vnu_sum_valid,
    input logic [       2*PLANES-1:0] msg_ram_read,
    input logic [       2*PLANES-1:0] msg_ram_write,
    input logic                       msg_beat_valid,
    input logic [PLANES*LANES*10-1:0] msg_beat_old,
    input logic                       msg_sh_valid,
    input logic                       msg_idle
);

`include "ajk_defs.vh"

    localparam integer ROLES   = (CLUSTER_ENABLE != 0) ? 2 : 1;
    localparam integer ENTRY_W = AJK_ENTRY_W;
    localparam integer MSG_W   = LANES * AJK_LLR_W;
    localparam integer DEPTH   = AJK_EDGE_DEPTH;

    function automatic int engine_depth(int index);
        return (index == 0) ? AJK_EDGE_DEPTH : (AJK_MAX_TYPES / (index + 1)) * AJK_PASS_ENTRIES;
    endfunction

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // BUILD
    initial begin
        a_engines_supported :
        assert ((CLU_ENGINES >= 1) && (CLU_ENGINES <= AJK_MAX_ENGINES));
    end

    // CONTROL KNOWN
    a_control_known :
    assert property (!$isunknown({seq_rd_valid, seq_bank, vnu_wr_valid, vnu_sum_valid}));

    a_read_known :
    assert property (seq_rd_valid |-> !$isunknown(
        {
            seq_rd_entry,
            seq_rd_engine_en,
            seq_rd_first_iter,
            seq_rd_tag[AJK_TAG_SIDE:AJK_TAG_KIND_LSB]
        }
    ));

    a_write_known :
    assert property (vnu_wr_valid |-> !$isunknown({vnu_wr_entry, vnu_wr_plane_en}));

    // ONE ACCESS PER RAM
    a_ram_read_or_write :
    assert property ((msg_ram_read & msg_ram_write) == '0);

    for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
        a_write_planes :
        assert property ({msg_ram_write[PLANES+plane], msg_ram_write[plane]} ==
                         ((vnu_wr_valid && vnu_wr_plane_en[plane]) ? {!seq_bank, seq_bank} : 2'b00));
    end

    // A write must land in the bank that the beat was not read from, so the
    // bank may not change under a write.
    a_bank_stable_on_write :
    assert property (vnu_wr_valid |-> $stable(seq_bank));

    // LATENCIES
    a_beat_follows_read :
    assert property (seq_rd_valid |-> ##AJK_MSG_RD_LAT msg_beat_valid);

    a_beat_has_read :
    assert property (msg_beat_valid |-> $past(seq_rd_valid, AJK_MSG_RD_LAT));

    a_first_iter_zero :
    assert property ((seq_rd_valid && seq_rd_first_iter) |-> ##AJK_MSG_RD_LAT !(|msg_beat_old));

    a_shift_follows_sum :
    assert property (vnu_sum_valid |=> msg_sh_valid);

    a_shift_has_sum :
    assert property (msg_sh_valid |-> $past(vnu_sum_valid));

    // IDLE
    a_idle_empty :
    assert property (msg_idle |-> !(msg_beat_valid || msg_sh_valid));

    // PLAIN BEATS
    wire rd_plain = (seq_rd_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_PLAIN);
    wire rd_side1 = seq_rd_tag[AJK_TAG_SIDE];

    a_plain_engine_zero :
    assert property ((seq_rd_valid && rd_plain) |-> (seq_rd_engine_en == ENGINES'(1)));

    if (PLANES > 1) begin : g_plain_planes
        a_plain_one_plane :
        assert property ((seq_rd_valid && rd_plain) |->
                         ##AJK_MSG_RD_LAT !(|msg_beat_old[PLANES*MSG_W-1:MSG_W]));
    end

    // WRITTEN ENTRIES
    // One bit per bank, plane and entry. The bank changes at the start of every
    // iteration, the first one of a job included, and the bits of the bank that
    // becomes the write bank are cleared there. A read therefore sees only what
    // the previous iteration of its own job wrote.
    logic [DEPTH-1:0] written[2][PLANES];
    logic             bank_q;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            bank_q <= 1'b0;
            for (int b = 0; b < 2; b++) begin
                for (int p = 0; p < PLANES; p++) begin
                    written[b][p] <= '0;
                end
            end
        end else begin
            bank_q <= seq_bank;
            if (seq_bank != bank_q) begin
                for (int p = 0; p < PLANES; p++) begin
                    written[!seq_bank][p] <= '0;
                end
            end
            if (vnu_wr_valid) begin
                for (int p = 0; p < PLANES; p++) begin
                    if (vnu_wr_plane_en[p]) begin
                        written[!seq_bank][p][vnu_wr_entry[(p/ROLES)*ENTRY_W+:ENTRY_W]] <= 1'b1;
                    end
                end
            end
        end
    end

    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
        localparam integer ENGINE_DEPTH = engine_depth(engine);
        localparam integer C1 = engine * ROLES;

        wire [ENTRY_W-1:0] rd_entry = seq_rd_entry[engine*ENTRY_W+:ENTRY_W];
        wire [ENTRY_W-1:0] wr_entry = vnu_wr_entry[engine*ENTRY_W+:ENTRY_W];
        wire               rd_en    = seq_rd_valid && seq_rd_engine_en[engine];
        wire               wr_en    = vnu_wr_valid && (vnu_wr_plane_en[C1+:ROLES] != '0);

        logic [ROLES-1:0] engine_ram_read;
        always_comb begin
            for (int role = 0; role < ROLES; role++) begin
                engine_ram_read[role] = msg_ram_read[C1+role] || msg_ram_read[PLANES+C1+role];
            end
        end

        // entries in range
        a_read_entry_range :
        assert property (rd_en |-> (int'(rd_entry) < ENGINE_DEPTH));

        a_write_entry_range :
        assert property (wr_en |-> (int'(wr_entry) < ENGINE_DEPTH));

        // idle engines
        a_idle_engine_not_read :
        assert property ((seq_rd_valid && !seq_rd_engine_en[engine]) |-> (engine_ram_read == '0));

        a_idle_engine_zero :
        assert property ((seq_rd_valid && !seq_rd_engine_en[engine]) |->
                         ##AJK_MSG_RD_LAT (msg_beat_old[C1*MSG_W+:ROLES*MSG_W] == '0));

        // Each plane of an engine is written at most once an entry in an iteration.
        for (genvar role = 0; role < ROLES; role++) begin : g_role
            a_write_once :
            assert property ((vnu_wr_valid && vnu_wr_plane_en[C1+role]) |->
                             !written[!seq_bank][C1+role][wr_entry]);
        end

        // The c1 plane (plane 0 on plain beats) holds a message at every slot
        // that a beat of R1 or a plain row reads, so it must have been written
        // in the previous iteration and must arrive known. The c2 plane is not
        // checked, because the c2 role sends nothing to its pair columns and
        // those entries are read but never written.
        wire c1_used = rd_en && !seq_rd_first_iter && (rd_plain ? (engine == 0) : !rd_side1);

        a_read_written :
        assert property (c1_used |-> written[seq_bank][C1][rd_entry]);

        a_read_known_data :
        assert property (c1_used |-> ##AJK_MSG_RD_LAT !$isunknown(msg_beat_old[C1*MSG_W+:MSG_W]));
    end

endmodule

bind ajk_msg ajk_msg_checker #(
    .LANES         (LANES),
    .CLUSTER_ENABLE(CLUSTER_ENABLE),
    .CLU_ENGINES   (CLU_ENGINES)
) u_msg_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_rd_valid     (seq_rd_valid),
    .seq_rd_first_iter(seq_rd_first_iter),
    .seq_rd_entry     (seq_rd_entry),
    .seq_rd_engine_en (seq_rd_engine_en),
    .seq_rd_tag       (seq_rd_tag),
    .seq_bank         (seq_bank),
    .vnu_wr_valid     (vnu_wr_valid),
    .vnu_wr_entry     (vnu_wr_entry),
    .vnu_wr_plane_en  (vnu_wr_plane_en),
    .vnu_sum_valid    (vnu_sum_valid),
    .msg_ram_read     (msg_ram_read),
    .msg_ram_write    (msg_ram_write),
    .msg_beat_valid   (msg_beat_valid),
    .msg_beat_old     (msg_beat_old),
    .msg_sh_valid     (msg_sh_valid),
    .msg_idle         (msg_idle)
);
