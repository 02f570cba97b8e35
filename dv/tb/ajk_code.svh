// A code and decoder configuration as the registers hold it, with the commit rules.

typedef bit [AJK_MAX_COLUMNS-1:0] ajk_cols_t;
typedef bit [AJK_MAX_ROWS-1:0] ajk_rows_t;

class ajk_code;
  string name;

  // GEOMETRY and DECODE fields, kept raw so that illegal values can be written
  int lift_l;
  int lift_m;
  int block_rows;
  int block_cols;
  int iter_cap;
  int damping;
  bit layered;
  int type_count;

  int row_weight[AJK_MAX_BLOCK_ROWS];
  int slot_bcol[AJK_MAX_BLOCK_ROWS][AJK_MAX_SLOTS];
  int slot_x[AJK_MAX_BLOCK_ROWS][AJK_MAX_SLOTS];
  int slot_y[AJK_MAX_BLOCK_ROWS][AJK_MAX_SLOTS];
  int prior[AJK_MAX_BLOCK_COLS];

  int type_row1[AJK_MAX_TYPES];
  int type_row2[AJK_MAX_TYPES];
  int type_s1a[AJK_MAX_TYPES];
  int type_s1b[AJK_MAX_TYPES];
  int type_s2a[AJK_MAX_TYPES];
  int type_s2b[AJK_MAX_TYPES];
  int type_w_rem[AJK_MAX_TYPES];  // signed sixteenths
  int type_w_pair[AJK_MAX_TYPES];

  function new(string name = "code");
    this.name = name;
    iter_cap  = 20;
    damping   = 0;
    foreach (prior[c]) prior[c] = 0;
    foreach (row_weight[r]) row_weight[r] = 0;
    foreach (slot_bcol[r, k]) begin
      slot_bcol[r][k] = 0;
      slot_x[r][k] = 0;
      slot_y[r][k] = 0;
    end
    foreach (type_row1[t]) begin
      type_row1[t] = 0;
      type_row2[t] = 0;
      type_s1a[t] = 0;
      type_s1b[t] = 0;
      type_s2a[t] = 0;
      type_s2b[t] = 0;
      type_w_rem[t] = 0;
      type_w_pair[t] = 0;
    end
  endfunction

  function ajk_code copy(string new_name = "");
    ajk_code c = new((new_name == "") ? name : new_name);
    c.lift_l = lift_l;
    c.lift_m = lift_m;
    c.block_rows = block_rows;
    c.block_cols = block_cols;
    c.iter_cap = iter_cap;
    c.damping = damping;
    c.layered = layered;
    c.type_count = type_count;
    c.row_weight = row_weight;
    c.slot_bcol = slot_bcol;
    c.slot_x = slot_x;
    c.slot_y = slot_y;
    c.prior = prior;
    c.type_row1 = type_row1;
    c.type_row2 = type_row2;
    c.type_s1a = type_s1a;
    c.type_s1b = type_s1b;
    c.type_s2a = type_s2a;
    c.type_s2b = type_s2b;
    c.type_w_rem = type_w_rem;
    c.type_w_pair = type_w_pair;
    return c;
  endfunction

  // BUILDING
  function void set_geometry(int l, int m, int rows, int cols);
    lift_l = l;
    lift_m = m;
    block_rows = rows;
    block_cols = cols;
  endfunction

  function void add_slot(int r, int bcol, int x, int y);
    int k = row_weight[r];
    slot_bcol[r][k] = bcol;
    slot_x[r][k] = x;
    slot_y[r][k] = y;
    row_weight[r] = k + 1;
  endfunction

  function void add_type(int r1, int r2, int s1a, int s1b, int s2a, int s2b, int w_rem = 16,
                         int w_pair = 16);
    int t = type_count;
    type_row1[t] = r1;
    type_row2[t] = r2;
    type_s1a[t] = s1a;
    type_s1b[t] = s1b;
    type_s2a[t] = s2a;
    type_s2b[t] = s2b;
    type_w_rem[t] = w_rem;
    type_w_pair[t] = w_pair;
    type_count = t + 1;
  endfunction

  function void set_priors(int value);
    foreach (prior[c]) prior[c] = value;
  endfunction

  // REGISTER IMAGE
  function void reg_image(ref bit [11:0] addr[$], ref bit [31:0] data[$]);
    addr.delete();
    data.delete();
    addr.push_back(AJK_REG_GEOMETRY);
    data.push_back(
        32'((lift_l & 'hF) | ((lift_m & 'hF) << 4) | ((block_rows & 'h7) << 8) |
                       ((block_cols & 'hF) << 12)));
    addr.push_back(AJK_REG_DECODE);
    data.push_back(32'((iter_cap & 'hFF) | ((damping & 'hF) << 8) | (int'(layered) << 16)));
    addr.push_back(AJK_REG_TYPES);
    data.push_back(32'(type_count & 'h1F));
    for (int r = 0; r < AJK_MAX_BLOCK_ROWS; r++) begin
      addr.push_back(AJK_REG_ROW_BASE + 12'(4 * r));
      data.push_back(32'(row_weight[r] & 'hF));
    end
    for (int c = 0; c < AJK_MAX_BLOCK_COLS; c++) begin
      addr.push_back(AJK_REG_PRIOR_BASE + 12'(4 * c));
      data.push_back(32'(prior[c] & 'h3FF));
    end
    for (int r = 0; r < AJK_MAX_BLOCK_ROWS; r++) begin
      for (int k = 0; k < AJK_MAX_SLOTS; k++) begin
        addr.push_back(AJK_REG_SLOT_BASE + 12'(32 * r + 4 * k));
        data.push_back(
            32'((slot_bcol[r][k] & 'h7) | ((slot_x[r][k] & 'hF) << 4) |
                           ((slot_y[r][k] & 'hF) << 8)));
      end
    end
    for (int t = 0; t < AJK_MAX_TYPES; t++) begin
      addr.push_back(AJK_REG_TYPE_BASE + 12'(8 * t));
      data.push_back(
          32'((type_row1[t] & 'h3) | ((type_row2[t] & 'h3) << 2) |
                         ((type_s1a[t] & 'h7) << 4) | ((type_s1b[t] & 'h7) << 8) |
                         ((type_s2a[t] & 'h7) << 12) | ((type_s2b[t] & 'h7) << 16)));
      addr.push_back(AJK_REG_TYPE_BASE + 12'(8 * t + 4));
      data.push_back(32'((type_w_rem[t] & 'h3F) | ((type_w_pair[t] & 'h3F) << 8)));
    end
  endfunction

  // GEOMETRY
  function int fold();
    if (lift_l < 1 || lift_l > AJK_MAX_LIFT || lift_m < 1 || lift_m > AJK_MAX_LIFT) return 0;
    if (lift_l * lift_m <= AJK_TB_LANES) return 1;
    if (lift_l % 2 == 0 && (lift_l / 2) * lift_m <= AJK_TB_LANES) return 2;
    return 0;
  endfunction

  function int lift_size();
    return lift_l * lift_m;
  endfunction

  function int columns();
    return block_cols * lift_l * lift_m;
  endfunction

  function int rows();
    return block_rows * lift_l * lift_m;
  endfunction

  function int synd_beats();
    return (rows() + 63) / 64;
  endfunction

  function int corr_beats();
    return (columns() + 63) / 64;
  endfunction

  function int soft_beats();
    return (columns() + 3) / 4;
  endfunction

  // Natural columns of one natural check.
  function void check_columns(int check, ref int cols[$]);
    int lm = lift_l * lift_m;
    int r = check / lm;
    int i = (check % lm) / lift_m;
    int j = check % lift_m;
    cols.delete();
    for (int k = 0; k < row_weight[r]; k++) begin
      cols.push_back(
          slot_bcol[r][k] * lm + ((i + slot_x[r][k]) % lift_l) * lift_m +
                     (j + slot_y[r][k]) % lift_m);
    end
  endfunction

  function ajk_rows_t syndrome_of(ajk_cols_t err);
    ajk_rows_t s = '0;
    int cols[$];
    for (int c = 0; c < rows(); c++) begin
      check_columns(c, cols);
      foreach (cols[n]) s[c] ^= err[cols[n]];
    end
    return s;
  endfunction

  function int weight_rows(ajk_rows_t v);
    int w = 0;
    for (int c = 0; c < rows(); c++) w += v[c];
    return w;
  endfunction

  // 1 when H x = s has a solution over GF(2).
  function bit in_image(ajk_rows_t s);
    bit [AJK_MAX_COLUMNS:0] eq[$];
    bit [AJK_MAX_COLUMNS:0] row;
    int cols[$];
    int rank = 0;
    for (int c = 0; c < rows(); c++) begin
      row = '0;
      check_columns(c, cols);
      foreach (cols[n]) row[cols[n]] ^= 1'b1;
      row[AJK_MAX_COLUMNS] = s[c];
      eq.push_back(row);
    end
    for (int col = 0; col < columns(); col++) begin
      int pivot = -1;
      for (int r = rank; r < eq.size(); r++) begin
        if (eq[r][col]) begin
          pivot = r;
          break;
        end
      end
      if (pivot < 0) continue;
      row = eq[pivot];
      eq[pivot] = eq[rank];
      eq[rank] = row;
      for (int r = 0; r < eq.size(); r++) begin
        if (r != rank && eq[r][col]) eq[r] ^= row;
      end
      rank++;
    end
    for (int r = rank; r < eq.size(); r++) begin
      if (eq[r][AJK_MAX_COLUMNS]) return 0;
    end
    return 1;
  endfunction

  // COMMIT RULES, in the order of the algorithm notes
  local function bit same_delta(int r1, int k1, int r2, int k2, int dx, int dy);
    return (((slot_x[r1][k1] - slot_x[r2][k2] - dx) % lift_l + 2 * lift_l) % lift_l == 0) &&
        (((slot_y[r1][k1] - slot_y[r2][k2] - dy) % lift_m + 2 * lift_m) % lift_m == 0);
  endfunction

  function int type_delta_x(int t);
    return ((slot_x[type_row1[t]][type_s1a[t]] - slot_x[type_row2[t]][type_s2a[t]]) % lift_l +
            lift_l) % lift_l;
  endfunction

  function int type_delta_y(int t);
    return ((slot_y[type_row1[t]][type_s1a[t]] - slot_y[type_row2[t]][type_s2a[t]]) % lift_m +
            lift_m) % lift_m;
  endfunction

  function int plain_rows(int types);
    int count = 0;
    for (int r = 0; r < block_rows && r < AJK_MAX_BLOCK_ROWS; r++) begin
      bit named = 0;
      for (int t = 0; t < types && t < AJK_MAX_TYPES; t++) begin
        if (type_row1[t] == r || type_row2[t] == r) named = 1;
      end
      if (!named) count++;
    end
    return count;
  endfunction

  function bit type_equal(int t, int u, bit mirror);
    int r1 = mirror ? type_row2[u] : type_row1[u];
    int r2 = mirror ? type_row1[u] : type_row2[u];
    int pa1 = mirror ? type_s2a[u] : type_s1a[u];
    int pa2 = mirror ? type_s1a[u] : type_s2a[u];
    int pb1 = mirror ? type_s2b[u] : type_s1b[u];
    int pb2 = mirror ? type_s1b[u] : type_s2b[u];
    if (type_row1[t] != r1 || type_row2[t] != r2) return 0;
    if (type_s1a[t] == pa1 && type_s2a[t] == pa2 && type_s1b[t] == pb1 && type_s2b[t] == pb2)
      return 1;
    if (type_s1a[t] == pb1 && type_s2a[t] == pb2 && type_s1b[t] == pa1 && type_s2b[t] == pa2)
      return 1;
    return 0;
  endfunction

  function bit type_self_mirror(int t);
    return type_equal(t, t, 1);
  endfunction

  // CLUSTER PASSES
  // Types per cluster pass as commit groups the first types of the register file. In flooding a
  // type joins the open pass when it has the same rows and the pass has room, in layered every
  // type is a pass of its own.
  function void cluster_passes(int types, int engines, ref int sizes[$]);
    sizes.delete();
    for (int t = 0; t < types && t < AJK_MAX_TYPES; t++) begin
      if (t > 0 && !layered && sizes[$] < engines && type_row1[t] == type_row1[t-1] &&
          type_row2[t] == type_row2[t-1])
        sizes[$] = sizes[$] + 1;
      else sizes.push_back(1);
    end
  endfunction

  function int flooding_passes(int engines);
    int sizes[$];
    bit keep = layered;
    layered = 0;
    cluster_passes(type_count, engines, sizes);
    layered = keep;
    return sizes.size();
  endfunction

  function string pass_text(int engines);
    int sizes[$];
    string text = "";
    bit keep = layered;
    layered = 0;
    cluster_passes(type_count, engines, sizes);
    layered = keep;
    foreach (sizes[p]) text = {text, (p == 0) ? "" : " ", $sformatf("%0d", sizes[p])};
    return (sizes.size() == 0) ? "none" : text;
  endfunction

  // Edge entries past the limit of any engine. Engine 0 holds the plain rows, its share of every
  // cluster pass and one pass for every type register past the sixteenth, engine e >= 1 only
  // the passes of more than e types.
  function bit storage_over(int types, int engines);
    int sizes[$];
    int per_pass = fold() * AJK_MAX_SLOTS;
    int extra = (types > AJK_MAX_TYPES) ? types - AJK_MAX_TYPES : 0;
    cluster_passes(types, engines, sizes);
    if ((plain_rows(types) + sizes.size() + extra) * per_pass > AJK_EDGE_DEPTH) return 1;
    for (int e = 1; e < engines; e++) begin
      int own = 0;
      foreach (sizes[p]) own += (sizes[p] > e);
      if (own * per_pass > (AJK_MAX_CPASSES / (e + 1)) * AJK_PASS_ENTRIES) return 1;
    end
    return 0;
  endfunction

  // Expected STATUS.ERROR of a commit. The register image is what the block holds: with the
  // cluster engine left out, TYPES reads as 0.
  function int commit_error(bit cluster_built, int engines = 1);
    int s = fold();
    int types = cluster_built ? type_count : 0;
    int lm = lift_l * lift_m;

    if (s == 0) return AJK_ERR_LIFT;
    if (block_rows < 1 || block_rows > AJK_MAX_BLOCK_ROWS || block_cols < 1 ||
        block_cols > AJK_MAX_BLOCK_COLS)
      return AJK_ERR_SHAPE;
    if (block_cols * lm > AJK_MAX_COLUMNS || block_rows * lm > AJK_MAX_ROWS) return AJK_ERR_SIZE;

    for (int r = 0; r < block_rows; r++) begin
      if (row_weight[r] < 1 || row_weight[r] > AJK_MAX_SLOTS) return AJK_ERR_SLOT;
      for (int k = 0; k < row_weight[r]; k++) begin
        if (slot_bcol[r][k] >= block_cols || slot_x[r][k] >= lift_l || slot_y[r][k] >= lift_m)
          return AJK_ERR_SLOT;
      end
    end

    for (int r = 0; r < block_rows; r++) begin
      for (int k = 0; k < row_weight[r]; k++) begin
        for (int n = k + 1; n < row_weight[r]; n++) begin
          if (slot_bcol[r][k] == slot_bcol[r][n] && slot_x[r][k] == slot_x[r][n] &&
              slot_y[r][k] == slot_y[r][n])
            return AJK_ERR_DUPLICATE;
        end
      end
    end

    for (int r = 0; r < block_rows; r++) begin
      for (int c = 0; c < block_cols; c++) begin
        int count = 0;
        for (int k = 0; k < row_weight[r]; k++) count += (slot_bcol[r][k] == c);
        if (count > AJK_MAX_BLOCK_MONO) return AJK_ERR_BLOCK_MONO;
      end
    end

    for (int c = 0; c < block_cols; c++) begin
      int count = 0;
      for (int r = 0; r < block_rows; r++) begin
        for (int k = 0; k < row_weight[r]; k++) count += (slot_bcol[r][k] == c);
      end
      if (count > AJK_MAX_COL_WEIGHT) return AJK_ERR_COL_WEIGHT;
    end

    if (block_cols * s > AJK_POST_WORDS || block_rows * s > AJK_CHECK_WORDS || storage_over(
            types, engines
        ))
      return AJK_ERR_STORAGE;

    if (types > AJK_MAX_TYPES) return AJK_ERR_TYPE_COUNT;

    for (int t = 0; t < types; t++) begin
      int r1 = type_row1[t];
      int r2 = type_row2[t];
      if (r1 >= block_rows || r2 >= block_rows) return AJK_ERR_TYPE_SLOTS;
      if (type_s1a[t] >= row_weight[r1] || type_s1b[t] >= row_weight[r1] ||
          type_s2a[t] >= row_weight[r2] || type_s2b[t] >= row_weight[r2])
        return AJK_ERR_TYPE_SLOTS;
      if (type_s1a[t] == type_s1b[t] || type_s2a[t] == type_s2b[t]) return AJK_ERR_TYPE_SLOTS;
      if (slot_bcol[r1][type_s1a[t]] != slot_bcol[r2][type_s2a[t]] ||
          slot_bcol[r1][type_s1b[t]] != slot_bcol[r2][type_s2b[t]])
        return AJK_ERR_TYPE_SLOTS;
      if (!same_delta(r1, type_s1b[t], r2, type_s2b[t], type_delta_x(t), type_delta_y(t)))
        return AJK_ERR_TYPE_SLOTS;
      if (r1 == r2 && type_delta_x(t) == 0 && type_delta_y(t) == 0) return AJK_ERR_TYPE_SLOTS;
    end

    for (int t = 0; t < types; t++) begin
      int r1 = type_row1[t];
      int r2 = type_row2[t];
      for (int k1 = 0; k1 < row_weight[r1]; k1++) begin
        for (int k2 = 0; k2 < row_weight[r2]; k2++) begin
          if (slot_bcol[r1][k1] == slot_bcol[r2][k2] && same_delta(
                  r1, k1, r2, k2, type_delta_x(t), type_delta_y(t)
              ) && !(k1 == type_s1a[t] && k2 == type_s2a[t]) &&
                  !(k1 == type_s1b[t] && k2 == type_s2b[t]))
            return AJK_ERR_TYPE_SHARE;
        end
      end
    end

    for (int t = 1; t < types; t++) begin
      for (int u = 0; u < t; u++) begin
        if (type_equal(t, u, 0) || type_equal(t, u, 1)) return AJK_ERR_TYPE_REPEAT;
      end
    end
    return AJK_ERR_NONE;
  endfunction

  // Every type that rules 10 and 11 accept, both orientations, for building cluster codes.
  function void candidate_types(ref int found[$][6]);
    ajk_code probe;
    found.delete();
    for (int r1 = 0; r1 < block_rows; r1++) begin
      for (int r2 = 0; r2 < block_rows; r2++) begin
        for (int a1 = 0; a1 < row_weight[r1]; a1++) begin
          for (int b1 = a1 + 1; b1 < row_weight[r1]; b1++) begin
            for (int a2 = 0; a2 < row_weight[r2]; a2++) begin
              for (int b2 = 0; b2 < row_weight[r2]; b2++) begin
                if (a2 == b2) continue;
                probe = copy();
                probe.type_count = 0;
                probe.add_type(r1, r2, a1, b1, a2, b2);
                if (probe.commit_error(1) == AJK_ERR_NONE)
                  found.push_back('{r1, r2, a1, b1, a2, b2});
              end
            end
          end
        end
      end
    end
  endfunction

  function string describe();
    return $sformatf(
        "%s: lift %0dx%0d, %0dx%0d blocks, %0d types, cap %0d, damping %0d, %s",
        name,
        lift_l,
        lift_m,
        block_rows,
        block_cols,
        type_count,
        iter_cap,
        damping,
        layered ? "layered" : "flooding"
    );
  endfunction
endclass
