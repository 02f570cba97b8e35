// Unit testbench of the cluster-region check unit against the fixed-point reference model.

`timescale 1ns / 1ps

module tb_clu #(
    parameter int CLU_ENGINES = 3
);

    `include "ajk_defs.vh"
    `include "ajk_dpi.svh"

    localparam int LANES = 121;
    localparam int ENGINES = CLU_ENGINES;
    localparam int PLANES = 2 * CLU_ENGINES;
    localparam int MSG_W = LANES * 10;
    localparam int POST_W = LANES * 17;
    localparam int WATCHDOG = 200000;  // cycles for the whole run
    localparam int DRAIN_WAIT = 64;  // cycles for the unit to go idle after the last beat

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    longint unsigned cycle = 0;

    always #5 clk = ~clk;
    always @(posedge clk) cycle <= cycle + 1;

    // DUT
    logic [             3:0] cfg_lift_m;
    logic [             6:0] cfg_lane_count;
    logic [     LANES*4-1:0] cfg_lane_j;
    logic                    cfg_fold2;
    logic [            31:0] cfg_type_row1;
    logic [            31:0] cfg_type_row2;
    logic [            47:0] cfg_type_slot1a;
    logic [            47:0] cfg_type_slot1b;
    logic [            47:0] cfg_type_slot2a;
    logic [            47:0] cfg_type_slot2b;
    logic [            95:0] cfg_type_w_rem;
    logic [            95:0] cfg_type_w_pair;
    logic [            15:0] cfg_type_xchg_word_off;
    logic [           111:0] cfg_type_xchg_group_rot;
    logic [            63:0] cfg_type_xchg_lane_rot;
    logic [  16*ENGINES-1:0] cfg_cpass_engine_en;
    logic [16*ENGINES*4-1:0] cfg_cpass_type;
    logic [16*ENGINES*8-1:0] cfg_cpass_entry;

    logic                    msg_beat_valid;
    logic [      POST_W-1:0] msg_beat_post;
    logic [PLANES*MSG_W-1:0] msg_beat_old;
    logic [            35:0] msg_beat_tag;
    logic [       LANES-1:0] msg_beat_syndrome;

    logic                    clu_em_valid;
    logic [PLANES*MSG_W-1:0] clu_em_new;
    logic [PLANES*MSG_W-1:0] clu_em_old;
    logic [      PLANES-1:0] clu_em_plane_en;
    logic [    PLANES*6-1:0] clu_em_weight;
    logic [   ENGINES*8-1:0] clu_em_entry;
    logic [             2:0] clu_em_post_word;
    logic [             6:0] clu_em_group_rot;
    logic [             3:0] clu_em_lane_rot;
    logic                    clu_em_pass_last;
    logic                    clu_idle;

    ajk_clu #(
        .LANES      (LANES),
        .CLU_ENGINES(CLU_ENGINES)
    ) u_dut (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .cfg_lift_m             (cfg_lift_m),
        .cfg_lane_count         (cfg_lane_count),
        .cfg_lane_j             (cfg_lane_j),
        .cfg_fold2              (cfg_fold2),
        .cfg_type_row1          (cfg_type_row1),
        .cfg_type_row2          (cfg_type_row2),
        .cfg_type_slot1a        (cfg_type_slot1a),
        .cfg_type_slot1b        (cfg_type_slot1b),
        .cfg_type_slot2a        (cfg_type_slot2a),
        .cfg_type_slot2b        (cfg_type_slot2b),
        .cfg_type_w_rem         (cfg_type_w_rem),
        .cfg_type_w_pair        (cfg_type_w_pair),
        .cfg_type_xchg_word_off (cfg_type_xchg_word_off),
        .cfg_type_xchg_group_rot(cfg_type_xchg_group_rot),
        .cfg_type_xchg_lane_rot (cfg_type_xchg_lane_rot),
        .cfg_cpass_engine_en    (cfg_cpass_engine_en),
        .cfg_cpass_type         (cfg_cpass_type),
        .cfg_cpass_entry        (cfg_cpass_entry),
        .msg_beat_valid         (msg_beat_valid),
        .msg_beat_post          (msg_beat_post),
        .msg_beat_old           (msg_beat_old),
        .msg_beat_tag           (msg_beat_tag),
        .msg_beat_syndrome      (msg_beat_syndrome),
        .clu_em_valid           (clu_em_valid),
        .clu_em_new             (clu_em_new),
        .clu_em_old             (clu_em_old),
        .clu_em_plane_en        (clu_em_plane_en),
        .clu_em_weight          (clu_em_weight),
        .clu_em_entry           (clu_em_entry),
        .clu_em_post_word       (clu_em_post_word),
        .clu_em_group_rot       (clu_em_group_rot),
        .clu_em_lane_rot        (clu_em_lane_rot),
        .clu_em_pass_last       (clu_em_pass_last),
        .clu_idle               (clu_idle)
    );

    // RANDOM NUMBERS
    // A generator of our own keeps every simulator on the same sequence for a seed.
    int unsigned rnd_state = 32'h1234_5678;

    function automatic int unsigned rnd();
        rnd_state = rnd_state ^ (rnd_state << 13);
        rnd_state = rnd_state ^ (rnd_state >> 17);
        rnd_state = rnd_state ^ (rnd_state << 5);
        return rnd_state;
    endfunction

    function automatic int rnd_range(int low, int high);
        return low + int'(rnd() % unsigned'(high - low + 1));
    endfunction

    // CODE UNDER TEST
    string code_name;
    int    code_l;
    int    code_m;
    int    code_rows;
    int    code_cols;
    int    code_d                                     [ 4];
    int    code_bcol                                  [ 4]                                   [8];
    int    code_x                                     [ 4]                                   [8];
    int    code_y                                     [ 4]                                   [8];
    int    code_types;
    int    type_row1                                  [16];
    int    type_row2                                  [16];
    int    type_slot                                  [16]                                   [4];
    int    type_w_rem                                 [16];
    int    type_w_pair                                [16];
    int    type_pass                                  [16];  // the model's pass of each type
    int    cpass_count;  // cluster passes of the unit
    int    cpass_engines                              [16];
    int    cpass_type                                 [16]                                   [4];
    int    cpass_base                                 [16]                                   [4];
    int    plain_count;
    bit    cfg_changed;

    int    fold;
    int    groups;
    int    lane_count;

    function automatic void code_begin(string name, int l, int m, int rows, int cols);
        code_name  = name;
        code_l     = l;
        code_m     = m;
        code_rows  = rows;
        code_cols  = cols;
        code_types = 0;
        for (int r = 0; r < 4; r++) code_d[r] = 0;
    endfunction

    function automatic void code_slot(int row, int bcol, int x, int y);
        code_bcol[row][code_d[row]] = bcol;
        code_x[row][code_d[row]]    = x;
        code_y[row][code_d[row]]    = y;
        code_d[row]++;
    endfunction

    function automatic void code_type(int row1, int row2, int s1a, int s1b, int s2a, int s2b);
        type_row1[code_types]    = row1;
        type_row2[code_types]    = row2;
        type_slot[code_types][0] = s1a;
        type_slot[code_types][1] = s1b;
        type_slot[code_types][2] = s2a;
        type_slot[code_types][3] = s2b;
        type_w_rem[code_types]   = rnd_range(-32, 31);
        type_w_pair[code_types]  = rnd_range(-32, 31);
        code_types++;
    endfunction

    // Registers into the model, then the derived configuration from the
    // fold and slot rules, computed here for the unit's inputs.
    function automatic int code_commit();
        int code;
        int passes;
        ajk_dpi_reset(LANES, 1, 1, CLU_ENGINES);
        void'(ajk_dpi_reg_write(
            AJK_REG_GEOMETRY, code_l | (code_m << 4) | (code_rows << 8) | (code_cols << 12), 4'hF, 1
        ));
        void'(ajk_dpi_reg_write(AJK_REG_DECODE, 10, 4'hF, 1));
        void'(ajk_dpi_reg_write(AJK_REG_TYPES, code_types, 4'hF, 1));
        for (int r = 0; r < code_rows; r++) begin
            void'(ajk_dpi_reg_write(AJK_REG_ROW_BASE + 4 * r, code_d[r], 4'hF, 1));
            for (int k = 0; k < code_d[r]; k++) begin
                void'(ajk_dpi_reg_write(
                    AJK_REG_SLOT_BASE + 32 * r + 4 * k,
                    code_bcol[r][k] | (code_x[r][k] << 4) | (code_y[r][k] << 8),
                    4'hF,
                    1
                ));
            end
        end
        for (int t = 0; t < code_types; t++) begin
            void'(ajk_dpi_reg_write(
                AJK_REG_TYPE_BASE + 8 * t,
                type_row1[t] | (type_row2[t] << 2) | (type_slot[t][0] << 4) |
                                    (type_slot[t][1] << 8) | (type_slot[t][2] << 12) | (type_slot[t][3] << 16),
                4'hF,
                1
            ));
            void'(ajk_dpi_reg_write(
                AJK_REG_TYPE_BASE + 8 * t + 4,
                (type_w_rem[t] & 63) | ((type_w_pair[t] & 63) << 8),
                4'hF,
                1
            ));
        end
        code = ajk_dpi_commit();
        if (code != 0) return code;

        passes = ajk_dpi_pass_count();
        plain_count = 0;
        for (int p = 0; p < passes; p++) begin
            if (ajk_dpi_pass_kind(p) == AJK_PASS_CLUSTER) type_pass[ajk_dpi_pass_index(p)] = p;
            else plain_count++;
        end

        fold           = (code_l * code_m <= LANES) ? 1 : 2;
        groups         = code_l / fold;
        lane_count     = groups * code_m;

        cfg_lift_m     = 4'(code_m);
        cfg_lane_count = 7'(lane_count);
        cfg_fold2      = (fold == 2);
        cfg_lane_j     = '0;
        for (int lane = 0; lane < lane_count; lane++) cfg_lane_j[lane*4+:4] = 4'(lane % code_m);

        cfg_type_row1           = '0;
        cfg_type_row2           = '0;
        cfg_type_slot1a         = '0;
        cfg_type_slot1b         = '0;
        cfg_type_slot2a         = '0;
        cfg_type_slot2b         = '0;
        cfg_type_w_rem          = '0;
        cfg_type_w_pair         = '0;
        cfg_type_xchg_word_off  = '0;
        cfg_type_xchg_group_rot = '0;
        cfg_type_xchg_lane_rot  = '0;
        for (int t = 0; t < code_types; t++) begin
            int r1 = type_row1[t];
            int r2 = type_row2[t];
            int k1 = type_slot[t][0];
            int k2 = type_slot[t][2];
            int dx = (code_x[r1][k1] - code_x[r2][k2] + code_l) % code_l;
            int dy = (code_y[r1][k1] - code_y[r2][k2] + code_m) % code_m;
            cfg_type_row1[t*2+:2]           = 2'(r1);
            cfg_type_row2[t*2+:2]           = 2'(r2);
            cfg_type_slot1a[t*3+:3]         = 3'(type_slot[t][0]);
            cfg_type_slot1b[t*3+:3]         = 3'(type_slot[t][1]);
            cfg_type_slot2a[t*3+:3]         = 3'(type_slot[t][2]);
            cfg_type_slot2b[t*3+:3]         = 3'(type_slot[t][3]);
            cfg_type_w_rem[t*6+:6]          = 6'(type_w_rem[t]);
            cfg_type_w_pair[t*6+:6]         = 6'(type_w_pair[t]);
            cfg_type_xchg_word_off[t]       = (dx % fold) != 0;
            cfg_type_xchg_group_rot[t*7+:7] = 7'((dx / fold) * code_m);
            cfg_type_xchg_lane_rot[t*4+:4]  = 4'(dy);
        end
        build_pass_table();
        cfg_changed = 1'b1;
        return 0;
    endfunction

    // Flooding pass table: a type joins the open pass when it has the same R1
    // and R2 and a free engine. Engine 0 numbers its entries after the plain
    // rows, every other engine by its own passes.
    function automatic void build_pass_table();
        int engine_passes[4] = '{0, 0, 0, 0};
        cpass_count = 0;
        for (int t = 0; t < code_types; t++) begin
            int c = cpass_count - 1;
            if (cpass_count == 0 || cpass_engines[c] == ENGINES ||
                type_row1[cpass_type[c][0]] != type_row1[t] || type_row2[cpass_type[c][0]] != type_row2[t]) begin
                c = cpass_count;
                cpass_count++;
                cpass_engines[c] = 0;
            end
            cpass_type[c][cpass_engines[c]] = t;
            cpass_engines[c]++;
        end
        cfg_cpass_engine_en = '0;
        cfg_cpass_type      = '0;
        cfg_cpass_entry     = '0;
        for (int c = 0; c < cpass_count; c++) begin
            for (int e = 0; e < cpass_engines[c]; e++) begin
                cpass_base[c][e] = (e == 0) ? (plain_count + c) * 8 * fold : engine_passes[e] * 8 * fold;
                engine_passes[e]++;
                cfg_cpass_engine_en[c*ENGINES+e] = 1'b1;
                cfg_cpass_type[(c*ENGINES+e)*4+:4] = 4'(cpass_type[c][e]);
                cfg_cpass_entry[(c*ENGINES+e)*8+:8] = 8'(cpass_base[c][e]);
            end
        end
    endfunction

    // BEATS AND EXPECTED EMITS
    class beat_c;
        bit   [            35:0] tag;
        logic [      POST_W-1:0] post;
        logic [PLANES*MSG_W-1:0] old;
        logic [       LANES-1:0] syndrome;
        int                      idle_before;
        bit                      plain_filler;  // idle cycles carry plain beats
    endclass

    class expect_c;
        logic  [PLANES*MSG_W-1:0] new_msg;
        logic  [PLANES*MSG_W-1:0] old;
        bit    [      PLANES-1:0] plane_en;
        bit    [    PLANES*6-1:0] weight;
        bit    [     ENGINES-1:0] engine_en;
        bit    [   ENGINES*8-1:0] entry;
        bit    [             2:0] post_word;
        bit    [             6:0] group_rot;
        bit    [             3:0] lane_rot;
        bit                       pass_last;
        string                    where;
    endclass

    bit tight_spacing = 1'b0;  // back-to-back beats and the bare emit gap
    beat_c drive_q[$];
    expect_c expect_q[$];
    expect_c sent_q[$];  // emit beats driven, waiting for their output

    int case_errors;
    int total_errors;
    int latency = -1;

    // DATA
    // Value classes: near zero for the correction table, mid range, and past
    // both saturation limits.
    int post_nat[AJK_MAX_COLUMNS];
    int old_nat[4][2][AJK_MAX_ROWS][8];
    int exp_edge[4][2][AJK_MAX_ROWS][8];
    int exp_new[4][2][AJK_MAX_ROWS][8];

    localparam int MODE_MIXED = 0;
    localparam int MODE_SATURATE = 1;
    localparam int MODE_FIRST = 2;
    localparam int MODE_SMALL = 3;

    function automatic int draw_post(int mode);
        int pick = rnd_range(0, 9);
        case (mode)
            MODE_SATURATE: return (rnd() & 1) ? rnd_range(60000, 65535) : rnd_range(-65536, -60000);
            MODE_SMALL: return rnd_range(-24, 24);
            default: begin
                if (pick < 4) return rnd_range(-40, 40);
                if (pick < 7) return rnd_range(-700, 700);
                if (pick < 9) return rnd_range(-65536, 65535);
                return rnd_range(-1, 1);
            end
        endcase
    endfunction

    function automatic int draw_old(int mode);
        int pick = rnd_range(0, 9);
        case (mode)
            MODE_FIRST:    return 0;
            MODE_SATURATE: return (rnd() & 1) ? 511 : -511;
            MODE_SMALL:    return rnd_range(-16, 16);
            default: begin
                if (pick < 5) return rnd_range(-511, 511);
                if (pick < 8) return rnd_range(-20, 20);
                if (pick < 9) return (rnd() & 1) ? 511 : -511;
                return 0;
            end
        endcase
    endfunction

    function automatic bit [16:0] junk_post();
        return 17'(rnd());
    endfunction

    // One cluster type: model run, beats and expected emits.
    // One cluster pass: a model run for the type of every enabled engine, then
    // the beats and expected emits. An idle engine's old planes are driven
    // unknown, so any use of them shows on its planes.
    task automatic queue_pass(int c, int mode, bit last_pass, int gap_extra);
        int positions = code_l * code_m;
        int lead = cpass_type[c][0];
        int r1 = type_row1[lead];
        int r2 = type_row2[lead];
        int sides = (r1 == r2) ? 1 : 2;
        int status;

        for (int e = 0; e < cpass_engines[c]; e++) begin
            int t = cpass_type[c][e];
            for (int role = 0; role < 2; role++) begin
                for (int pos = 0; pos < positions; pos++) begin
                    for (int k = 0; k < 8; k++) begin
                        old_nat[e][role][pos][k] = draw_old(mode);
                        ajk_dpi_pass_set_old(role, pos, k, old_nat[e][role][pos][k]);
                    end
                end
            end
            status = ajk_dpi_pass_run(type_pass[t]);
            if (status != 0) begin
                $error("%s: model refused the pass of type %0d", code_name, t);
                case_errors++;
                return;
            end
            for (int role = 0; role < 2; role++) begin
                for (int pos = 0; pos < positions; pos++) begin
                    for (int k = 0; k < 8; k++) begin
                        exp_edge[e][role][pos][k] = ajk_dpi_pass_edge(role, pos, k);
                        exp_new[e][role][pos][k]  = ajk_dpi_pass_new(role, pos, k);
                    end
                end
            end
        end

        for (int phase = 0; phase < 2; phase++) begin
            bit emit = (phase == 1);
            int beat_index = 0;
            for (int side = 0; side < sides; side++) begin
                int row = side ? r2 : r1;
                int d = code_d[row];
                for (int w = 0; w < fold; w++) begin
                    for (int step = 0; step < d; step++) begin
                        int k = emit ? d - 1 - step : step;
                        beat_c b = new();
                        bit role1 = (side == 0);
                        bit role2 = (r1 == r2) || (side == 1);
                        bit last_beat = (side == sides - 1) && (w == fold - 1) && (step == d - 1);
                        bit [7:0] entry = 8'(cpass_base[c][0] + 8 * w + k);
                        bit [2:0] post_word = 3'(rnd());
                        bit [6:0] group_rot = 7'(rnd());
                        bit [3:0] lane_rot = 4'(rnd());
                        bit pass_last = emit && last_beat && (last_pass || (rnd() % 4 == 0));

                        b.tag = '0;
                        b.tag[AJK_TAG_KIND_LSB+:2] = emit ? AJK_KIND_EMIT : AJK_KIND_COLLECT;
                        b.tag[AJK_TAG_SIDE] = 1'(side);
                        b.tag[AJK_TAG_SLOT_LSB+:3] = 3'(k);
                        b.tag[AJK_TAG_WORD] = 1'(w);
                        b.tag[AJK_TAG_CPASS_LSB+:4] = 4'(c);
                        b.tag[AJK_TAG_FIRST] = (step == 0);
                        b.tag[AJK_TAG_LAST] = (step == d - 1);
                        b.tag[AJK_TAG_PASS_LAST] = pass_last;
                        b.tag[AJK_TAG_ENTRY_LSB+:8] = entry;
                        b.tag[AJK_TAG_PWORD_LSB+:3] = post_word;
                        b.tag[AJK_TAG_GROT_LSB+:7] = group_rot;
                        b.tag[AJK_TAG_LROT_LSB+:4] = lane_rot;

                        // Spacing: the first emit beat waits the emit gap plus a little.
                        if (emit && beat_index == 0)
                            b.idle_before = AJK_CLU_EMIT_GAP - 1 + gap_extra;
                        else if (tight_spacing) b.idle_before = 0;
                        else if (!emit && beat_index == 0) b.idle_before = rnd_range(0, 3);
                        else b.idle_before = (rnd() % 8 == 0) ? 1 : 0;
                        b.plain_filler = (rnd() % 2 == 0);

                        b.old = {(PLANES * MSG_W) {1'bx}};
                        for (int lane = 0; lane < LANES; lane++) begin
                            if (lane < lane_count) begin
                                int g = lane / code_m;
                                int j = lane % code_m;
                                int pos = (w + g * fold) * code_m + j;
                                int column = ajk_dpi_edge_column(row, pos, k);
                                b.post[lane*17+:17] = 17'(post_nat[column]);
                                for (int e = 0; e < cpass_engines[c]; e++) begin
                                    b.old[(2*e)*MSG_W+lane*10+:10] = role1 ? 10'(old_nat[e][0][pos][k]) : 10'(rnd());
                                    b.old[(2*e+1)*MSG_W+lane*10+:10] = role2 ? 10'(old_nat[e][1][pos][k]) : 10'(rnd());
                                end
                                b.syndrome[lane] =
                                    1'(ajk_dpi_get_syndrome((row * positions + pos) / 64) >>
                                       ((row * positions + pos) % 64));
                            end else begin
                                b.post[lane*17+:17] = junk_post();
                                for (int e = 0; e < cpass_engines[c]; e++) begin
                                    b.old[(2*e)*MSG_W+lane*10+:10]   = 10'(rnd());
                                    b.old[(2*e+1)*MSG_W+lane*10+:10] = 10'(rnd());
                                end
                                b.syndrome[lane] = 1'(rnd());
                            end
                        end
                        drive_q.push_back(b);

                        if (emit) begin
                            expect_c ex = new();
                            ex.where = $sformatf("%s pass %0d side %0d word %0d slot %0d",
                                                 code_name, c, side, w, k);
                            ex.post_word = post_word;
                            ex.group_rot = group_rot;
                            ex.lane_rot = lane_rot;
                            ex.pass_last = pass_last;
                            ex.new_msg = '0;
                            ex.old = '0;
                            ex.plane_en = '0;
                            ex.weight = '0;
                            ex.engine_en = '0;
                            ex.entry = '0;
                            for (int e = 0; e < cpass_engines[c]; e++) begin
                                int t = cpass_type[c][e];
                                bit pair = role1 && (k == type_slot[t][0] || k == type_slot[t][1]);
                                bit [1:0] planes = '0;
                                ex.engine_en[e]  = 1'b1;
                                ex.entry[e*8+:8] = 8'(cpass_base[c][e] + 8 * w + k);
                                for (int lane = 0; lane < lane_count; lane++) begin
                                    int g = lane / code_m;
                                    int j = lane % code_m;
                                    int pos = (w + g * fold) * code_m + j;
                                    bit edge0 = role1 && exp_edge[e][0][pos][k] != 0;
                                    bit edge1 = role2 && exp_edge[e][1][pos][k] != 0;
                                    if (lane == 0) planes = {edge1, edge0};
                                    else if (planes != {edge1, edge0}) begin
                                        $error(
                                            "%s: model edge flags of engine %0d differ across lanes",
                                            ex.where, e);
                                        case_errors++;
                                    end
                                    if (edge0)
                                        ex.new_msg[(2*e)*MSG_W+lane*10+:10] = 10'(exp_new[e][0][pos][k]);
                                    if (edge1)
                                        ex.new_msg[(2*e+1)*MSG_W+lane*10+:10] = 10'(exp_new[e][1][pos][k]);
                                end
                                ex.plane_en[2*e+:2] = planes;
                                if (planes[0]) begin
                                    ex.old[(2*e)*MSG_W+:MSG_W] = b.old[(2*e)*MSG_W+:MSG_W];
                                    ex.weight[(2*e)*6+:6] = 6'(pair ? type_w_pair[t] : type_w_rem[t]);
                                end
                                if (planes[1]) begin
                                    ex.old[(2*e+1)*MSG_W+:MSG_W] = b.old[(2*e+1)*MSG_W+:MSG_W];
                                    ex.weight[(2*e+1)*6+:6] = 6'(type_w_rem[t]);
                                end
                            end
                            expect_q.push_back(ex);
                        end
                        beat_index++;
                    end
                end
            end
        end
    endtask

    task automatic load_trial_inputs(int mode);
        int columns = code_cols * code_l * code_m;
        int checks = code_rows * code_l * code_m;
        ajk_dpi_pass_clear();
        for (int c = 0; c < columns; c++) begin
            post_nat[c] = draw_post(mode);
            ajk_dpi_pass_set_post(c, post_nat[c]);
        end
        ajk_dpi_clear_syndrome();
        for (int word = 0; word * 64 < checks; word++) begin
            ajk_dpi_set_syndrome(word, {rnd(), rnd()});
        end
    endtask

    // DRIVER
    task automatic drive_idle(bit plain);
        msg_beat_valid <= plain;
        msg_beat_tag   <= plain ? 36'(AJK_KIND_PLAIN) | (36'(rnd()) << 2) : 36'(rnd());
        msg_beat_post  <= {POST_W{1'bx}};
        msg_beat_old   <= {(PLANES * MSG_W) {1'bx}};
        @(posedge clk);
    endtask

    task automatic drive_all();
        // The unit registers its derived configuration, so beats start a few
        // cycles after a new one, as they do after a commit.
        if (cfg_changed) begin
            repeat (3) drive_idle(1'b0);
            cfg_changed = 1'b0;
        end
        while (drive_q.size() > 0) begin
            beat_c b = drive_q.pop_front();
            repeat (b.idle_before) drive_idle(b.plain_filler);
            msg_beat_valid    <= 1'b1;
            msg_beat_tag      <= b.tag;
            msg_beat_post     <= b.post;
            msg_beat_old      <= b.old;
            msg_beat_syndrome <= b.syndrome;
            if (b.tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_EMIT) sent_q.push_back(expect_q.pop_front());
            @(posedge clk);
        end
        msg_beat_valid <= 1'b0;
        msg_beat_tag   <= '0;
    endtask

    task automatic wait_drained();
        int waited = 0;
        while ((sent_q.size() > 0 || !clu_idle) && waited < DRAIN_WAIT) begin
            @(posedge clk);
            waited++;
        end
        if (sent_q.size() > 0) begin
            $error("%s: %0d emit beats never came out", code_name, sent_q.size());
            case_errors++;
            sent_q.delete();
        end
        if (!clu_idle) begin
            $error("%s: unit not idle %0d cycles after the last beat", code_name, DRAIN_WAIT);
            case_errors++;
        end
    endtask

    // MONITOR
    int mismatch_prints = 0;

    function automatic void report(string what, expect_c e, int lane, int expected, int actual);
        case_errors++;
        if (mismatch_prints < 20) begin
            $error("%s: %s lane %0d expected %0d actual %0d", e.where, what, lane, expected,
                   actual);
            mismatch_prints++;
        end
    endfunction

    longint unsigned emit_in_cycles[$];
    longint unsigned first_collect_cycle;
    longint unsigned last_emit_cycle;

    always @(posedge clk) begin
        if (!rst_n) emit_in_cycles.delete();
        else if (msg_beat_valid && msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_EMIT)
            emit_in_cycles.push_back(cycle);
        if (msg_beat_valid && msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_COLLECT && msg_beat_tag[AJK_TAG_FIRST] &&
            !msg_beat_tag[AJK_TAG_SIDE] && !msg_beat_tag[AJK_TAG_WORD])
            first_collect_cycle = cycle;
        if (clu_em_valid) last_emit_cycle = cycle;
    end

    always @(posedge clk) begin
        if (rst_n && clu_em_valid) begin
            if (sent_q.size() == 0) begin
                $error("%s: emit beat with no emit read beat behind it", code_name);
                case_errors++;
            end else begin
                automatic expect_c e = sent_q.pop_front();
                automatic int this_latency = int'(cycle - emit_in_cycles.pop_front());
                if (latency < 0) latency = this_latency;
                else if (this_latency != latency) report("latency", e, 0, latency, this_latency);
                if (clu_em_plane_en !== e.plane_en)
                    report("plane enables", e, 0, e.plane_en, clu_em_plane_en);
                if (clu_em_post_word !== e.post_word)
                    report("post word", e, 0, e.post_word, clu_em_post_word);
                if (clu_em_group_rot !== e.group_rot)
                    report("group rotation", e, 0, e.group_rot, clu_em_group_rot);
                if (clu_em_lane_rot !== e.lane_rot)
                    report("lane rotation", e, 0, e.lane_rot, clu_em_lane_rot);
                if (clu_em_pass_last !== e.pass_last)
                    report("pass last", e, 0, e.pass_last, clu_em_pass_last);
                for (int engine = 0; engine < ENGINES; engine++) begin
                    if (e.engine_en[engine] && clu_em_entry[engine*8+:8] !== e.entry[engine*8+:8])
                        report($sformatf("engine %0d entry", engine), e, 0, e.entry[engine*8+:8],
                               clu_em_entry[engine*8+:8]);
                end
                // A plane without a message must be exactly 0 in every field,
                // on an idle engine as well.
                for (int plane = 0; plane < PLANES; plane++) begin
                    if (clu_em_weight[plane*6+:6] !== e.weight[plane*6+:6])
                        report($sformatf("plane %0d weight", plane), e, 0, $signed(
                               e.weight[plane*6+:6]), $signed(clu_em_weight[plane*6+:6]));
                    for (int lane = 0; lane < LANES; lane++) begin
                        automatic int at = plane * MSG_W + lane * 10;
                        if (clu_em_old[at+:10] !== e.old[at+:10])
                            report($sformatf("plane %0d old", plane), e, lane, $signed(e.old[at+:10]
                                   ), $signed(clu_em_old[at+:10]));
                        if ((lane < lane_count || !e.plane_en[plane]) && clu_em_new[at+:10] !== e.new_msg[at+:10])
                            report($sformatf("plane %0d new", plane), e, lane, $signed(
                                   e.new_msg[at+:10]), $signed(clu_em_new[at+:10]));
                    end
                end
            end
        end
    end

    // WATCHDOG
    always @(posedge clk) begin
        if (cycle > WATCHDOG) begin
            $error("watchdog: %0d cycles", WATCHDOG);
            $display("0 passed, 1 failed");
            $finish;
        end
    end

    // CASES
    int random_codes = 8;
    int cases_passed = 0;
    int cases_failed = 0;

    task automatic finish_case(string name);
        total_errors += case_errors;
        if (case_errors == 0) begin
            cases_passed++;
            $display("PASS %s", name);
        end else begin
            cases_failed++;
            $display("FAIL %s (%0d mismatches)", name, case_errors);
        end
        case_errors = 0;
        mismatch_prints = 0;
    endtask

    task automatic run_code(int modes[$]);
        int code = code_commit();
        if (code != 0) begin
            $error("%s: the model rejected the configuration with code %0d", code_name, code);
            case_errors++;
            finish_case(code_name);
            return;
        end
        foreach (modes[i]) begin
            load_trial_inputs(modes[i]);
            for (int c = 0; c < cpass_count; c++) begin
                queue_pass(c, modes[i], c == cpass_count - 1, rnd_range(0, 2));
            end
            drive_all();
            wait_drained();
        end
        finish_case(code_name);
    endtask

    // The one-type acceptance shape: lift 12 x 6, one row of seven slots, a
    // same-row type whose pair slots are also rem slots of the other role.
    task automatic code_same_row_12x6();
        code_begin("same_row_12x6", 12, 6, 1, 4);
        code_slot(0, 0, 0, 0);
        code_slot(0, 0, 1, 0);
        code_slot(0, 1, 0, 0);
        code_slot(0, 1, 1, 0);
        code_slot(0, 2, 0, 0);
        code_slot(0, 2, 0, 2);
        code_slot(0, 3, 0, 0);
        code_type(0, 0, 1, 3, 0, 2);
    endtask

    // Block 0 = 1 + x + x^2 carries both pairs: slot 1 is 1a of one cluster and 2b
    // of the next.
    task automatic code_chain_12x6();
        code_begin("chain_12x6", 12, 6, 1, 3);
        code_slot(0, 0, 0, 0);
        code_slot(0, 0, 1, 0);
        code_slot(0, 0, 2, 0);
        code_slot(0, 1, 0, 0);
        code_slot(0, 1, 0, 1);
        code_slot(0, 1, 0, 3);
        code_slot(0, 2, 0, 0);
        code_type(0, 0, 1, 2, 0, 1);
    endtask

    // A cross-row type with a single rem2 slot, followed at once by a same-row type.
    task automatic code_cross_row_6x4();
        code_begin("cross_row_6x4", 6, 4, 2, 4);
        code_slot(0, 0, 1, 1);
        code_slot(0, 1, 2, 0);
        code_slot(0, 2, 0, 0);
        code_slot(0, 3, 0, 3);
        code_slot(0, 2, 1, 2);
        code_slot(0, 3, 1, 1);
        code_slot(1, 0, 0, 0);
        code_slot(1, 1, 1, 3);
        code_slot(1, 2, 3, 1);
        code_type(0, 1, 0, 1, 0, 1);
        code_type(0, 0, 4, 5, 2, 3);
    endtask

    // Two words a block. The offset x of the first type is odd, so word 1 wraps
    // into word 0 with one more group.
    task automatic code_fold2_carry();
        code_begin("fold2_12x12_carry", 12, 12, 1, 2);
        code_slot(0, 0, 0, 0);
        code_slot(0, 0, 1, 0);
        code_slot(0, 1, 0, 0);
        code_slot(0, 1, 1, 0);
        code_slot(0, 0, 3, 5);
        code_slot(0, 1, 2, 7);
        code_type(0, 0, 1, 3, 0, 2);
    endtask

    // Two words a block, offsets (3, 4) and (4, 9): group and lane rotations with and without the wrap.
    task automatic code_fold2_groups();
        code_begin("fold2_12x12_groups", 12, 12, 1, 2);
        code_slot(0, 0, 3, 4);
        code_slot(0, 0, 0, 0);
        code_slot(0, 1, 5, 6);
        code_slot(0, 1, 2, 2);
        code_slot(0, 0, 7, 1);
        code_slot(0, 1, 9, 3);
        code_type(0, 0, 0, 2, 1, 3);
        code_type(0, 0, 4, 5, 0, 2);
    endtask

    // Two words a block, offset x of 11: the word that wraps moves by the last group.
    task automatic code_fold2_wrap();
        code_begin("fold2_12x12_wrap", 12, 12, 1, 2);
        code_slot(0, 0, 11, 0);
        code_slot(0, 0, 0, 0);
        code_slot(0, 1, 11, 5);
        code_slot(0, 1, 0, 5);
        code_slot(0, 0, 4, 4);
        code_slot(0, 1, 6, 1);
        code_type(0, 0, 0, 2, 1, 3);
    endtask

    // Two rows of weight 8 over four block columns with twelve legal types, eight
    // of them on the row pair (0, 1), so that passes fill every engine and the
    // passes of the other row pairs leave engines idle.
    task automatic code_twelve_types();
        int row0[8][3] = '{
            '{0, 0, 0},
            '{0, 10, 4},
            '{1, 0, 0},
            '{1, 10, 4},
            '{2, 0, 0},
            '{2, 11, 4},
            '{3, 0, 0},
            '{3, 11, 4}
        };
        int row1[8][3] = '{
            '{0, 0, 3},
            '{0, 9, 4},
            '{1, 0, 3},
            '{1, 9, 4},
            '{2, 1, 0},
            '{2, 9, 1},
            '{3, 1, 0},
            '{3, 9, 1}
        };
        int types[12][6] = '{
            '{0, 0, 0, 2, 1, 3},
            '{0, 0, 4, 6, 5, 7},
            '{0, 1, 0, 2, 0, 2},
            '{0, 1, 0, 2, 1, 3},
            '{0, 1, 1, 3, 0, 2},
            '{0, 1, 1, 3, 1, 3},
            '{0, 1, 4, 6, 4, 6},
            '{0, 1, 4, 6, 5, 7},
            '{0, 1, 5, 7, 4, 6},
            '{0, 1, 5, 7, 5, 7},
            '{1, 1, 0, 2, 1, 3},
            '{1, 1, 4, 6, 5, 7}
        };
        code_begin("twelve_types_12x6", 12, 6, 2, 4);
        for (int k = 0; k < 8; k++) code_slot(0, row0[k][0], row0[k][1], row0[k][2]);
        for (int k = 0; k < 8; k++) code_slot(1, row1[k][0], row1[k][1], row1[k][2]);
        for (int t = 0; t < 12; t++)
            code_type(types[t][0], types[t][1], types[t][2], types[t][3], types[t][4], types[t][5]);
    endtask

    // The three-type acceptance shape, A = 1 + y + y^2 and B = 1 + y^2 + x^6 y with
    // the identity column. Its types are taken from every legal candidate in
    // order, as long as the model's commit accepts them.
    task automatic code_three_types();
        code_begin("three_types_12x6", 12, 6, 1, 3);
        code_slot(0, 0, 0, 0);
        code_slot(0, 0, 0, 1);
        code_slot(0, 0, 0, 2);
        code_slot(0, 1, 0, 0);
        code_slot(0, 1, 0, 2);
        code_slot(0, 1, 6, 1);
        code_slot(0, 2, 0, 0);
        for (int a1 = 0; a1 < 7; a1++) begin
            for (int b1 = a1 + 1; b1 < 7; b1++) begin
                for (int a2 = 0; a2 < 7; a2++) begin
                    for (int b2 = 0; b2 < 7; b2++) begin
                        if (a2 == b2 || code_types == AJK_MAX_TYPES) continue;
                        code_type(0, 0, a1, b1, a2, b2);
                        if (code_commit() != 0) code_types--;
                    end
                end
            end
        end
    endtask

    // Empty rem sets: type 0 has no rem1 slot, type 1 no rem2 slot.
    task automatic code_empty_rem();
        code_begin("empty_rem_4x3", 4, 3, 3, 3);
        code_slot(0, 0, 0, 0);
        code_slot(0, 1, 0, 0);
        code_slot(1, 0, 1, 0);
        code_slot(1, 1, 1, 0);
        code_slot(1, 2, 0, 0);
        code_slot(2, 0, 2, 0);
        code_slot(2, 1, 2, 0);
        code_type(0, 1, 0, 1, 0, 1);
        code_type(1, 2, 0, 1, 0, 1);
    endtask

    // Lift 1 x 1: one lane, offset zero between two rows.
    task automatic code_lift1();
        code_begin("lift_1x1", 1, 1, 2, 3);
        code_slot(0, 0, 0, 0);
        code_slot(0, 1, 0, 0);
        code_slot(1, 0, 0, 0);
        code_slot(1, 1, 0, 0);
        code_slot(1, 2, 0, 0);
        code_type(0, 1, 0, 1, 0, 1);
    endtask

    // All 121 lanes in use: lift 11 x 11 folds into one full word.
    task automatic code_full_lanes();
        code_begin("full_lanes_11x11", 11, 11, 1, 2);
        code_slot(0, 0, 0, 0);
        code_slot(0, 0, 5, 7);
        code_slot(0, 1, 1, 1);
        code_slot(0, 1, 6, 8);
        code_slot(0, 0, 2, 3);
        code_slot(0, 1, 9, 10);
        code_type(0, 0, 1, 3, 0, 2);
    endtask

    // Random legal codes: a type is drawn first (offset, pair slots), the rows are
    // filled with other slots, and the model's commit rules decide. A rejected draw
    // is drawn again.
    function automatic bit code_random(int index);
        for (int attempt = 0; attempt < 400; attempt++) begin
            int l, m, rows, cols, max_cols, dx, dy, a_col, b_col;
            int d[2];
            int slot_col[2][8];
            int slot_x[2][8];
            int slot_y[2][8];
            int pick[4];
            bit same;
            bit fold2 = (rnd() % 4 == 0);
            if (fold2) begin
                l = 12;
                m = rnd_range(11, 12);
            end else begin
                do begin
                    l = rnd_range(1, 12);
                    m = rnd_range(1, 12);
                end while (l * m > LANES);
            end
            same     = fold2 || (l * m > 72) || (rnd() % 2 == 0);
            rows     = same ? 1 : 2;
            max_cols = AJK_MAX_COLUMNS / (l * m);
            if (max_cols > 8) max_cols = 8;
            cols = rnd_range(1, max_cols);
            dx   = rnd_range(0, l - 1);
            dy   = rnd_range(0, m - 1);
            if (same && dx == 0 && dy == 0) continue;
            a_col = rnd_range(0, cols - 1);
            b_col = rnd_range(0, cols - 1);

            // Pair slots: 2a and 2b on row R2, 1a and 1b offset by delta on row R1.
            for (int r = 0; r < 2; r++) d[r] = 0;
            for (int side = 0; side < 2; side++) begin
                int x2 = rnd_range(0, l - 1);
                int y2 = rnd_range(0, m - 1);
                int row2 = same ? 0 : 1;
                int col = side ? b_col : a_col;
                slot_col[row2][d[row2]] = col;
                slot_x[row2][d[row2]]   = x2;
                slot_y[row2][d[row2]]   = y2;
                pick[2+side]            = d[row2];
                d[row2]++;
                slot_col[0][d[0]] = col;
                slot_x[0][d[0]]   = (x2 + dx) % l;
                slot_y[0][d[0]]   = (y2 + dy) % m;
                pick[side]        = d[0];
                d[0]++;
            end

            // Other slots, then a shuffle of every row.
            for (int r = 0; r < rows; r++) begin
                int target = rnd_range(d[r] > 2 ? d[r] : 2, 8);
                while (d[r] < target) begin
                    slot_col[r][d[r]] = rnd_range(0, cols - 1);
                    slot_x[r][d[r]]   = rnd_range(0, l - 1);
                    slot_y[r][d[r]]   = rnd_range(0, m - 1);
                    d[r]++;
                end
                for (int k = d[r] - 1; k > 0; k--) begin
                    int other = rnd_range(0, k);
                    int col = slot_col[r][k];
                    int x = slot_x[r][k];
                    int y = slot_y[r][k];
                    slot_col[r][k] = slot_col[r][other];
                    slot_x[r][k] = slot_x[r][other];
                    slot_y[r][k] = slot_y[r][other];
                    slot_col[r][other] = col;
                    slot_x[r][other] = x;
                    slot_y[r][other] = y;
                    for (int p = 0; p < 4; p++) begin
                        bit on_row = (p < 2) ? (r == 0) : (r == (same ? 0 : 1));
                        if (on_row && pick[p] == k) pick[p] = other;
                        else if (on_row && pick[p] == other) pick[p] = k;
                    end
                end
            end

            code_begin($sformatf("random_%0d", index), l, m, rows, cols);
            for (int r = 0; r < rows; r++) begin
                for (int k = 0; k < d[r]; k++)
                code_slot(r, slot_col[r][k], slot_x[r][k], slot_y[r][k]);
            end
            code_type(0, same ? 0 : 1, pick[0], pick[1], pick[2], pick[3]);
            if (code_commit() == 0) begin
                $display(
                    "%s: lift %0d x %0d, %0d row(s), d %0d/%0d, slots %0d %0d %0d %0d, delta (%0d, %0d)",
                    code_name, l, m, rows, d[0], d[rows-1], pick[0], pick[1], pick[2], pick[3], dx,
                    dy);
                return 1'b1;
            end
        end
        return 1'b0;
    endfunction

    // A pass cut off by the sequencer (a dropped iteration), then whole passes.
    task automatic drop_and_restart();
        int cut;
        code_cross_row_6x4();
        code_name = "drop_and_restart";
        if (code_commit() != 0) begin
            $error("%s: configuration rejected", code_name);
            case_errors++;
        end else begin
            for (int attempt = 0; attempt < 6; attempt++) begin
                load_trial_inputs(MODE_MIXED);
                queue_pass(attempt % cpass_count, MODE_MIXED, 1'b1, 0);
                cut = rnd_range(1, drive_q.size() - 1);
                while (drive_q.size() > cut) begin
                    beat_c dropped = drive_q.pop_back();
                    if (dropped.tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_EMIT)
                        void'(expect_q.pop_back());
                end
                drive_all();
                wait_drained();
                load_trial_inputs(MODE_MIXED);
                for (int c = 0; c < cpass_count; c++)
                queue_pass(c, MODE_MIXED, c == cpass_count - 1, 0);
                drive_all();
                wait_drained();
            end
        end
        finish_case(code_name);
    endtask

    // One type of the acceptance shape with no spacing beyond the emit gap. The
    // span from its first collect beat at the unit to its last emit beat out is
    // printed for the iteration budget.
    task automatic acceptance_span(bit three_types);
        if (three_types) code_three_types();
        else code_same_row_12x6();
        code_name = three_types ? "acceptance_span_three" : "acceptance_span";
        if (code_commit() != 0) begin
            $error("%s: configuration rejected", code_name);
            case_errors++;
        end else begin
            tight_spacing = 1'b1;
            repeat (4) @(posedge clk);
            load_trial_inputs(MODE_MIXED);
            queue_pass(0, MODE_MIXED, 1'b1, 0);
            drive_all();
            wait_drained();
            tight_spacing = 1'b0;
            $display(
                "%0d-type pass of 7 slots on %0d engines: %0d cycles from the first collect beat in to the last emit beat out",
                cpass_engines[0], ENGINES, last_emit_cycle - first_collect_cycle + 1);
        end
        finish_case(code_name);
    endtask

    // RESET IN THE MIDDLE OF A PASS
    task automatic reset_mid_pass();
        int cut;
        code_same_row_12x6();
        code_name = "reset_mid_pass";
        if (code_commit() != 0) begin
            $error("%s: configuration rejected", code_name);
            case_errors++;
        end else begin
            load_trial_inputs(MODE_MIXED);
            queue_pass(0, MODE_MIXED, 1'b1, 0);
            cut = rnd_range(3, drive_q.size() - 2);
            while (drive_q.size() > cut) begin
                beat_c dropped = drive_q.pop_back();
                if (dropped.tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_EMIT) void'(expect_q.pop_back());
            end
            fork
                drive_all();
                begin
                    repeat (rnd_range(2, 10)) @(posedge clk);
                    rst_n <= 1'b0;
                end
            join
            @(posedge clk);
            if (clu_em_valid !== 1'b0 || clu_idle !== 1'b1) begin
                $error("%s: outputs not quiet in reset", code_name);
                case_errors++;
            end
            sent_q.delete();
            rst_n <= 1'b1;
            @(posedge clk);
            load_trial_inputs(MODE_MIXED);
            queue_pass(0, MODE_MIXED, 1'b1, 0);
            drive_all();
            wait_drained();
        end
        finish_case(code_name);
    endtask

    initial begin
        int seed;
        string only;
        static
        int
        modes_default[$] = '{MODE_MIXED, MODE_SATURATE, MODE_FIRST, MODE_SMALL, MODE_MIXED};
        if ($value$plusargs("seed=%d", seed)) rnd_state = 32'(seed) * 32'h9E37_79B9 + 32'h7F4A_7C15;
        if (rnd_state == 0) rnd_state = 1;
        if (!$value$plusargs("case=%s", only)) only = "";
        void'($value$plusargs("random_codes=%d", random_codes));

        msg_beat_valid    = 1'b0;
        msg_beat_tag      = '0;
        msg_beat_post     = '0;
        msg_beat_old      = '0;
        msg_beat_syndrome = '0;
        total_errors      = 0;
        case_errors       = 0;
        code_same_row_12x6();
        void'(code_commit());
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);

        if (only == "" || only == "same_row_12x6") begin
            code_same_row_12x6();
            run_code(modes_default);
        end
        if (only == "" || only == "chain_12x6") begin
            code_chain_12x6();
            run_code(modes_default);
        end
        if (only == "" || only == "cross_row_6x4") begin
            code_cross_row_6x4();
            run_code(modes_default);
        end
        if (only == "" || only == "fold2_12x12_carry") begin
            code_fold2_carry();
            run_code(modes_default);
        end
        if (only == "" || only == "fold2_12x12_groups") begin
            code_fold2_groups();
            run_code(modes_default);
        end
        if (only == "" || only == "fold2_12x12_wrap") begin
            code_fold2_wrap();
            run_code(modes_default);
        end
        if (only == "" || only == "twelve_types_12x6") begin
            code_twelve_types();
            run_code(modes_default);
        end
        if (only == "" || only == "three_types_12x6") begin
            code_three_types();
            $display("three_types_12x6: %0d types, %0d passes on %0d engines", code_types,
                     cpass_count, ENGINES);
            run_code(modes_default);
        end
        if (only == "" || only == "empty_rem_4x3") begin
            code_empty_rem();
            run_code(modes_default);
        end
        if (only == "" || only == "lift_1x1") begin
            code_lift1();
            run_code(modes_default);
        end
        if (only == "" || only == "full_lanes_11x11") begin
            code_full_lanes();
            run_code(modes_default);
        end
        if (only == "" || only == "random") begin
            for (int index = 0; index < random_codes; index++) begin
                if (code_random(index)) begin
                    run_code(modes_default);
                end else begin
                    $error("random_%0d: no legal code drawn", index);
                    case_errors++;
                    finish_case($sformatf("random_%0d", index));
                end
            end
        end
        if (only == "" || only == "drop_and_restart") begin
            drop_and_restart();
        end
        if (only == "" || only == "acceptance_span") begin
            acceptance_span(1'b0);
        end
        if (only == "" || only == "acceptance_span_three") begin
            acceptance_span(1'b1);
        end
        if (only == "" || only == "reset_mid_pass") begin
            reset_mid_pass();
        end

        $display("emit latency %0d cycles, emit gap %0d cycles", latency, AJK_CLU_EMIT_GAP);
        $display("%0d passed, %0d failed", cases_passed, cases_failed);
        if (cases_failed != 0) $error("cluster unit test failed");
        $finish;
    end

endmodule
