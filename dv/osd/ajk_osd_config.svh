// A post-processor configuration: the code's base matrix with MODE, SEARCH and COST.

class ajk_osd_config;
  string name;
  ajk_code code;  // GEOMETRY, ROW and SLOT; priors and types are the decoder's and unused here
  int cost[AJK_OSD_MAX_BLOCK_COLS];
  int singles;  // SEARCH.K
  int lambda;  // SEARCH.LAMBDA
  bit forced;  // MODE.FORCE
  local int rank_value;

  function new(ajk_code code, int singles = 0, int lambda = 0, bit forced = 1, string name = "");
    this.code = code;
    this.name = (name == "") ? code.name : name;
    this.singles = singles;
    this.lambda = lambda;
    this.forced = forced;
    rank_value = -1;
    foreach (cost[c]) cost[c] = 1;
  endfunction

  function ajk_osd_config copy(string new_name = "");
    ajk_osd_config c = new(
        code.copy(), singles, lambda, forced, (new_name == "") ? name : new_name
    );
    c.cost = cost;
    return c;
  endfunction

  function void random_costs(int low, int high);
    foreach (cost[c]) cost[c] = $urandom_range(high, low);
  endfunction

  // COUNTS
  function int rows();
    return code.rows();
  endfunction

  function int columns();
    return code.columns();
  endfunction

  function int synd_beats();
    return (rows() + 63) / 64;
  endfunction

  function int soft_beats();
    return (columns() + 3) / 4;
  endfunction

  function int corr_beats();
    return (columns() + 63) / 64;
  endfunction

  function int column_cost(int q);
    return cost[q/(code.lift_l*code.lift_m)];
  endfunction

  // REGISTER IMAGE
  function void reg_image(ref bit [11:0] addr[$], ref bit [31:0] data[$]);
    addr.delete();
    data.delete();
    addr.push_back(AJK_OSD_REG_GEOMETRY);
    data.push_back(
        32'((code.lift_l & 'hF) | ((code.lift_m & 'hF) << 4) |
                       ((code.block_rows & 'h7) << 8) | ((code.block_cols & 'hF) << 12)));
    for (int r = 0; r < AJK_OSD_MAX_BLOCK_ROWS; r++) begin
      addr.push_back(AJK_OSD_REG_ROW_BASE + 12'(4 * r));
      data.push_back(32'(code.row_weight[r] & 'hF));
    end
    for (int r = 0; r < AJK_OSD_MAX_BLOCK_ROWS; r++) begin
      for (int k = 0; k < AJK_OSD_MAX_SLOTS; k++) begin
        addr.push_back(AJK_OSD_REG_SLOT_BASE + 12'(32 * r + 4 * k));
        data.push_back(
            32'((code.slot_bcol[r][k] & 'h7) | ((code.slot_x[r][k] & 'hF) << 4) |
                           ((code.slot_y[r][k] & 'hF) << 8)));
      end
    end
    addr.push_back(AJK_OSD_REG_MODE);
    data.push_back(32'(forced));
    addr.push_back(AJK_OSD_REG_SEARCH);
    data.push_back(32'((singles & 'hFF) | ((lambda & 'h1F) << 8)));
    for (int c = 0; c < AJK_OSD_MAX_BLOCK_COLS; c++) begin
      addr.push_back(AJK_OSD_REG_COST_BASE + 12'(4 * c));
      data.push_back(32'(cost[c] & 'hFF));
    end
  endfunction

  // COMMIT RULES
  // Written from the commit table of the interface, apart from the model, so that the two are
  // compared on every commit.
  function int commit_error(int max_rows, int max_cols, int max_singles, int max_lambda);
    int l = code.lift_l & 'hF;
    int m = code.lift_m & 'hF;
    int block_rows = code.block_rows & 'h7;
    int block_cols = code.block_cols & 'hF;
    int k_value = singles & 'hFF;
    int l_value = lambda & 'h1F;

    if (l < 1 || l > AJK_OSD_MAX_LIFT || m < 1 || m > AJK_OSD_MAX_LIFT) return AJK_OSD_CERR_LIFT;
    if (block_rows < 1 || block_rows > AJK_OSD_MAX_BLOCK_ROWS || block_cols < 1 ||
        block_cols > AJK_OSD_MAX_BLOCK_COLS)
      return AJK_OSD_CERR_SHAPE;
    if (block_cols * l * m > max_cols || block_rows * l * m > max_rows) return AJK_OSD_CERR_SIZE;

    for (int r = 0; r < block_rows; r++) begin
      int d = code.row_weight[r] & 'hF;
      if (d < 1 || d > AJK_OSD_MAX_SLOTS) return AJK_OSD_CERR_SLOT;
      for (int k = 0; k < d; k++) begin
        if ((code.slot_bcol[r][k] & 'h7) >= block_cols || (code.slot_x[r][k] & 'hF) >= l ||
            (code.slot_y[r][k] & 'hF) >= m)
          return AJK_OSD_CERR_SLOT;
      end
    end

    for (int r = 0; r < block_rows; r++) begin
      for (int k = 0; k < code.row_weight[r]; k++) begin
        for (int n = k + 1; n < code.row_weight[r]; n++) begin
          if (code.slot_bcol[r][k] == code.slot_bcol[r][n] &&
              code.slot_x[r][k] == code.slot_x[r][n] && code.slot_y[r][k] == code.slot_y[r][n])
            return AJK_OSD_CERR_DUPLICATE;
        end
      end
    end

    for (int r = 0; r < block_rows; r++) begin
      for (int c = 0; c < block_cols; c++) begin
        int count = 0;
        for (int k = 0; k < code.row_weight[r]; k++) count += (code.slot_bcol[r][k] == c);
        if (count > AJK_OSD_MAX_BLOCK_MONO) return AJK_OSD_CERR_BLOCK_MONO;
      end
    end

    for (int c = 0; c < block_cols; c++) begin
      int count = 0;
      for (int r = 0; r < block_rows; r++) begin
        for (int k = 0; k < code.row_weight[r]; k++) count += (code.slot_bcol[r][k] == c);
      end
      if (count > AJK_OSD_MAX_COL_WEIGHT) return AJK_OSD_CERR_COL_WEIGHT;
    end

    if (k_value > max_singles || l_value > max_lambda) return AJK_OSD_CERR_SEARCH;
    return AJK_OSD_CERR_NONE;
  endfunction

  // GF(2)
  // Rank of H by plain Gauss-Jordan over the checks. Any method gives the same rank, so the
  // status beat's RANK is checked against it without the model.
  function int rank();
    ajk_cols_t eq[$];
    int cols[$];
    int r = 0;
    if (rank_value >= 0) return rank_value;
    for (int c = 0; c < rows(); c++) begin
      ajk_cols_t row = '0;
      code.check_columns(c, cols);
      foreach (cols[n]) row[cols[n]] ^= 1'b1;
      eq.push_back(row);
    end
    for (int q = 0; q < columns(); q++) begin
      int pivot = -1;
      for (int n = r; n < eq.size(); n++) begin
        if (eq[n][q]) begin
          pivot = n;
          break;
        end
      end
      if (pivot < 0) continue;
      begin
        ajk_cols_t row = eq[pivot];
        eq[pivot] = eq[r];
        eq[r] = row;
        for (int n = 0; n < eq.size(); n++) if (n != r && eq[n][q]) eq[n] ^= row;
      end
      r++;
    end
    rank_value = r;
    return r;
  endfunction

  // Largest candidate index that the search can report.
  function int max_index();
    return singles + lambda * (lambda - 1) / 2;
  endfunction

  function bit fits(int max_rows, int max_cols);
    return rows() <= max_rows && columns() <= max_cols;
  endfunction

  function string describe();
    return $sformatf(
        "%s: lift %0dx%0d, %0dx%0d blocks, %0d rows, %0d columns, K %0d, lambda %0d, FORCE %0d",
        name,
        code.lift_l,
        code.lift_m,
        code.block_rows,
        code.block_cols,
        rows(),
        columns(),
        singles,
        lambda,
        forced
    );
  endfunction
endclass

// Base matrix of a decoder case file. Only GEOMETRY, ROW and SLOT writes are taken, because
// every other decoder offset maps no register of the post-processor.
function automatic ajk_code ajk_osd_load_case(string path, string name);
  ajk_code code = new(name);
  int fd;
  string line;
  code.set_geometry(0, 0, 0, 0);
  fd = $fopen(path, "r");
  if (fd == 0) return null;
  while ($fgets(
      line, fd
  )) begin
    int unsigned addr;
    int unsigned data;
    if ($sscanf(line, "write 0x%h 0x%h", addr, data) != 2) continue;
    if (addr == AJK_OSD_REG_GEOMETRY) begin
      code.lift_l = data & 'hF;
      code.lift_m = (data >> 4) & 'hF;
      code.block_rows = (data >> 8) & 'h7;
      code.block_cols = (data >> 12) & 'hF;
    end else if (addr >= AJK_OSD_REG_ROW_BASE && addr < AJK_OSD_REG_ROW_BASE + 16) begin
      code.row_weight[(addr-AJK_OSD_REG_ROW_BASE)/4] = data & 'hF;
    end else if (addr >= AJK_OSD_REG_SLOT_BASE && addr < AJK_OSD_REG_SLOT_BASE + 128) begin
      int r = (addr - AJK_OSD_REG_SLOT_BASE) / 32;
      int k = ((addr - AJK_OSD_REG_SLOT_BASE) % 32) / 4;
      code.slot_bcol[r][k] = data & 'h7;
      code.slot_x[r][k] = (data >> 4) & 'hF;
      code.slot_y[r][k] = (data >> 8) & 'hF;
    end
  end
  $fclose(fd);
  return code;
endfunction
