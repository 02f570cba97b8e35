// Cluster pass table of the commit, with the edge-memory check of every engine.

module ajk_host_commit_passes #(
    parameter integer CLUSTER_ENABLE = 1,
    parameter integer CLU_ENGINES    = 3
) (
    input wire clk,
    input wire rst_n,

    // SEQUENCE
    input  wire host_commit_start,
    input  wire host_commit_step_group,
    output wire host_commit_group_last,

    // CONFIGURATION
    input wire            host_regs_layered,
    input wire [     4:0] host_regs_type_count,
    input wire [16*2-1:0] host_regs_type_row1,
    input wire [16*2-1:0] host_regs_type_row2,
    input wire [     4:0] host_commit_type_count,
    input wire            cfg_fold2,
    input wire [     2:0] cfg_plain_count,

    // STORAGE RULE
    output wire host_commit_passes_bad,

    // PASS TABLE
    output reg [                 4:0] cfg_cpass_count,
    output reg [            16*2-1:0] cfg_cpass_row1,
    output reg [            16*2-1:0] cfg_cpass_row2,
    output reg [  16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    output reg [16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    output reg [16*CLU_ENGINES*8-1:0] cfg_cpass_entry
);

    `include "ajk_defs.vh"

    localparam HAS_CLUSTER = (CLUSTER_ENABLE != 0);
    localparam [4:0] TYPES_MAX = AJK_MAX_TYPES[4:0];
    localparam integer ENGINE_W = AJK_ENGINE_CNT_W;
    localparam [ENGINE_W-1:0] ENGINES = CLU_ENGINES[ENGINE_W-1:0];
    localparam integer ENGINE_INDEX_W = 2;
    localparam [9:0] ENGINE0_DEPTH = AJK_EDGE_DEPTH[9:0];
    // edge entries of engine e >= 1, which takes part in at most 16/(e+1) passes
    function integer engine_depth;
        input integer engine_index;
        begin
            engine_depth = (AJK_MAX_CPASSES / (engine_index + 1)) * AJK_PASS_ENTRIES;
        end
    endfunction

    // CLUSTER PASSES
    // One type a cycle. A flooding type joins the open pass on the same ordered
    // row pair while the pass has a free engine, and otherwise opens a new pass.
    reg [AJK_TYPE_W-1:0] host_commit_group_type_q;
    reg [AJK_ROW_W-1:0] host_commit_group_row1_q;
    reg [AJK_ROW_W-1:0] host_commit_group_row2_q;
    reg [ENGINE_W-1:0] host_commit_group_fill_q;  // types in the open pass
    reg [AJK_TYPE_CNT_W-1:0] host_commit_group_passes_q[0:AJK_MAX_ENGINES-1];  // passes of every engine

    wire [AJK_ROW_W-1:0]        host_commit_group_row1  = host_regs_type_row1[host_commit_group_type_q*AJK_ROW_W+:AJK_ROW_W];
    wire [AJK_ROW_W-1:0]        host_commit_group_row2  = host_regs_type_row2[host_commit_group_type_q*AJK_ROW_W+:AJK_ROW_W];
    wire                        host_commit_group_valid = HAS_CLUSTER && host_commit_step_group &&
                                              ({1'b0, host_commit_group_type_q} < host_regs_type_count);
    wire                        host_commit_group_join  = !host_regs_layered && (host_commit_group_fill_q != {ENGINE_W{1'b0}}) &&
                                              (host_commit_group_fill_q < ENGINES) &&
                                              (host_commit_group_row1 == host_commit_group_row1_q) &&
                                              (host_commit_group_row2 == host_commit_group_row2_q);
    wire [ENGINE_INDEX_W-1:0]   host_commit_group_engine = host_commit_group_join ? host_commit_group_fill_q[ENGINE_INDEX_W-1:0] :
                                                            {ENGINE_INDEX_W{1'b0}};
    wire [AJK_CPASS_W-1:0]      host_commit_group_pass   = cfg_cpass_count[AJK_CPASS_W-1:0] -
                                               {{(AJK_CPASS_W - 1) {1'b0}}, host_commit_group_join};
    wire [AJK_TYPE_CNT_W-1:0]   host_commit_group_engine_pass = host_commit_group_passes_q[host_commit_group_engine];
    wire [AJK_TYPE_CNT_W-1:0]   host_commit_group_base_unit = (host_commit_group_engine == {ENGINE_INDEX_W{1'b0}}) ?
        ({2'd0, cfg_plain_count} + {1'b0, host_commit_group_pass}) : host_commit_group_engine_pass;
    wire [AJK_ENTRY_W-1:0]      host_commit_group_base = cfg_fold2 ? {host_commit_group_base_unit[3:0], 4'd0} :
                                                         {host_commit_group_base_unit[4:0], 3'd0};

    // STORAGE
    // Types past the sixteenth have no registers, so each counts as a pass of
    // engine 0 here and TYPE_COUNT reports them if nothing else fails first.
    wire [3:0] host_commit_type_extra = (host_commit_type_count > TYPES_MAX) ? (host_commit_type_count[3:0] - TYPES_MAX[3:0]) : 4'd0;
    wire [5:0] host_commit_engine0_units = {3'd0, cfg_plain_count} + {1'b0, host_commit_group_passes_q[0]} +
                               {2'd0, host_commit_type_extra};
    wire [9:0] host_commit_engine0_entries = cfg_fold2 ? {host_commit_engine0_units, 4'd0} : {1'b0, host_commit_engine0_units, 3'd0};

    reg [CLU_ENGINES-1:0] host_commit_entries_bad;
    reg [9:0] host_commit_engine_entries;
    integer engine;

    always @(*) begin
        host_commit_entries_bad[0] = (host_commit_engine0_entries > ENGINE0_DEPTH);
        host_commit_engine_entries = 10'd0;
        for (engine = 1; engine < CLU_ENGINES; engine = engine + 1) begin
            host_commit_engine_entries = cfg_fold2 ? {1'b0, host_commit_group_passes_q[engine], 4'd0} :
                                         {2'd0, host_commit_group_passes_q[engine], 3'd0};
            host_commit_entries_bad[engine] = ({22'd0, host_commit_engine_entries} >
                                               engine_depth(engine));
        end
    end

    assign host_commit_passes_bad = |host_commit_entries_bad;

    assign host_commit_group_last = &host_commit_group_type_q;

    // GROUPING STATE
    integer index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_commit_group_type_q <= {AJK_TYPE_W{1'b0}};
            host_commit_group_row1_q <= {AJK_ROW_W{1'b0}};
            host_commit_group_row2_q <= {AJK_ROW_W{1'b0}};
            host_commit_group_fill_q <= {ENGINE_W{1'b0}};
            for (index = 0; index < AJK_MAX_ENGINES; index = index + 1) begin
                host_commit_group_passes_q[index] <= {AJK_TYPE_CNT_W{1'b0}};
            end
        end else begin
            if (host_commit_start) begin
                host_commit_group_type_q <= {AJK_TYPE_W{1'b0}};
                host_commit_group_fill_q <= {ENGINE_W{1'b0}};
                for (index = 0; index < AJK_MAX_ENGINES; index = index + 1) begin
                    host_commit_group_passes_q[index] <= {AJK_TYPE_CNT_W{1'b0}};
                end
            end
            if (host_commit_step_group) begin
                host_commit_group_type_q <= host_commit_group_type_q + 1'b1;
            end
            if (host_commit_group_valid) begin
                host_commit_group_row1_q <= host_commit_group_row1;
                host_commit_group_row2_q <= host_commit_group_row2;
                host_commit_group_fill_q <= {1'b0, host_commit_group_engine} + 1'b1;
                host_commit_group_passes_q[host_commit_group_engine] <= host_commit_group_engine_pass + 1'b1;
            end
        end
    end

    // PASS TABLE
    // The table is cleared when the commit starts and filled one type a cycle.
    integer pass;
    integer pass_engine;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cfg_cpass_count     <= 5'd0;
            cfg_cpass_row1      <= {(16 * 2) {1'b0}};
            cfg_cpass_row2      <= {(16 * 2) {1'b0}};
            cfg_cpass_engine_en <= {(16 * CLU_ENGINES) {1'b0}};
            cfg_cpass_type      <= {(16 * CLU_ENGINES * 4) {1'b0}};
            cfg_cpass_entry     <= {(16 * CLU_ENGINES * 8) {1'b0}};
        end else begin
            if (host_commit_start) begin
                cfg_cpass_count     <= 5'd0;
                cfg_cpass_row1      <= {(16 * 2) {1'b0}};
                cfg_cpass_row2      <= {(16 * 2) {1'b0}};
                cfg_cpass_engine_en <= {(16 * CLU_ENGINES) {1'b0}};
                cfg_cpass_type      <= {(16 * CLU_ENGINES * 4) {1'b0}};
                cfg_cpass_entry     <= {(16 * CLU_ENGINES * 8) {1'b0}};
            end
            if (host_commit_group_valid && !host_commit_group_join) begin
                cfg_cpass_count <= cfg_cpass_count + 1'b1;
            end
            for (pass = 0; pass < AJK_MAX_CPASSES; pass = pass + 1) begin
                if (host_commit_group_valid && !host_commit_group_join && (host_commit_group_pass == pass[AJK_CPASS_W-1:0])) begin
                    cfg_cpass_row1[pass*2+:2] <= host_commit_group_row1;
                    cfg_cpass_row2[pass*2+:2] <= host_commit_group_row2;
                end
                for (
                    pass_engine = 0; pass_engine < CLU_ENGINES; pass_engine = pass_engine + 1
                ) begin
                    if (host_commit_group_valid && (host_commit_group_pass == pass[AJK_CPASS_W-1:0]) &&
                        (host_commit_group_engine == pass_engine[ENGINE_INDEX_W-1:0])) begin
                        cfg_cpass_engine_en[pass*CLU_ENGINES+pass_engine] <= 1'b1;
                        cfg_cpass_type[(pass*CLU_ENGINES+pass_engine)*4+:4]  <= host_commit_group_type_q;
                        cfg_cpass_entry[(pass*CLU_ENGINES+pass_engine)*8+:8] <= host_commit_group_base;
                    end
                end
            end
        end
    end

endmodule
