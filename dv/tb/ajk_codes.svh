// Codes that the tests decode. Priors are in eighths: 37 is about p = 0.01.
// Cluster codes that stand for real codes carry the counting numbers of the algorithm notes, in
// sixteenths: with T same-row types over every check, W_REM = 1/(2T) and W_PAIR = 1/T, also
// for a self-mirror type. The two-row codes, the sixteen-type code and the cluster_weights
// tests keep odd weights on purpose, to exercise the weighting arithmetic.

class ajk_codes;
  // [[144,12,12]] bivariate bicycle code, A = x^3 + y + y^2, B = y^3 + x + x^2, with a third
  // block column of syndrome-error columns.
  static function ajk_code gross(int cap = 20, bit with_synd_errors = 1);
    ajk_code c = new(with_synd_errors ? "gross" : "gross_ab");
    c.set_geometry(12, 6, 1, with_synd_errors ? 3 : 2);
    c.add_slot(0, 0, 3, 0);
    c.add_slot(0, 0, 0, 1);
    c.add_slot(0, 0, 0, 2);
    c.add_slot(0, 1, 0, 3);
    c.add_slot(0, 1, 1, 0);
    c.add_slot(0, 1, 2, 0);
    if (with_synd_errors) c.add_slot(0, 2, 0, 0);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  // One row with one same-row type over every check: block 0 = 1 + x + x^2 carries both pairs.
  static function ajk_code cluster_one(int cap = 20);
    ajk_code c = new("cluster_one");
    c.set_geometry(12, 6, 1, 3);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 2, 0);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 0, 1);
    c.add_slot(0, 1, 0, 3);
    c.add_slot(0, 2, 0, 0);
    c.add_type(0, 0, 1, 2, 0, 1, 8, 16);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  // Bivariate bicycle, A = 1 + x + x^2 and B = 1 + y + y^2, with a same-row type in each of
  // the two blocks. Every column of block 0 sits in clusters of both types.
  static function ajk_code cluster_two(int cap = 20);
    ajk_code c = new("cluster_two");
    c.set_geometry(12, 6, 1, 3);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 2, 0);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 0, 1);
    c.add_slot(0, 1, 0, 2);
    c.add_slot(0, 2, 0, 0);
    c.add_type(0, 0, 4, 5, 3, 4, 4, 8);
    c.add_type(0, 0, 1, 2, 0, 1, 4, 8);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  // Bivariate bicycle A = 1 + y + y^2, B = 1 + y^2 + x^6 y with the identity syndrome-error
  // column, slots in block column and exponent order. The three same-row types are those that
  // find_types in dv/scripts/gen_cases.py lists for this definition (case cluster_three_types).
  static function ajk_code three_type(int cap = 20);
    ajk_code c = new("three_type");
    c.set_geometry(12, 6, 1, 3);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 0, 1);
    c.add_slot(0, 0, 0, 2);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 0, 2);
    c.add_slot(0, 1, 6, 1);
    c.add_slot(0, 2, 0, 0);
    c.add_type(0, 0, 1, 2, 0, 1, 3, 5);  // nearest sixteenths of 1/6 and 1/3
    c.add_type(0, 0, 2, 4, 0, 3, 3, 5);
    c.add_type(0, 0, 4, 5, 5, 3, 3, 5);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  // A = 1 + y + y^2, B = 1 + y^3 + x^6 with the identity column, types from find_types in
  // dv/scripts/gen_cases.py (case cluster_four_types). Types 1 to 3 have offsets y^3, x^6 and
  // x^6 y^3 of order two, so each is its own mirror. With three
  // engines the first pass holds the ordinary type beside two self-mirror ones.
  static function ajk_code four_type(int cap = 20);
    ajk_code c = new("four_type");
    c.set_geometry(12, 6, 1, 3);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 0, 1);
    c.add_slot(0, 0, 0, 2);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 0, 3);
    c.add_slot(0, 1, 6, 0);
    c.add_slot(0, 2, 0, 0);
    c.add_type(0, 0, 1, 2, 0, 1, 2, 4);
    c.add_type(0, 0, 3, 4, 4, 3, 2, 4);
    c.add_type(0, 0, 3, 5, 5, 3, 2, 4);
    c.add_type(0, 0, 4, 5, 5, 4, 2, 4);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  // Two rows of weight 8 over four block columns with exactly twelve legal types: four
  // same-row and eight cross-row.
  static function ajk_code two_row_base(string name);
    ajk_code c = new(name);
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
    c.set_geometry(12, 6, 2, 4);
    for (int k = 0; k < 8; k++) c.add_slot(0, row0[k][0], row0[k][1], row0[k][2]);
    for (int k = 0; k < 8; k++) c.add_slot(1, row1[k][0], row1[k][1], row1[k][2]);
    c.set_priors(37);
    return c;
  endfunction

  static function void twelve_types(ref int types[12][6]);
    types = '{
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
  endfunction

  static function ajk_code twelve_type(int cap = 20);
    ajk_code c = two_row_base("twelve_type");
    int types[12][6];
    twelve_types(types);
    for (int t = 0; t < 12; t++)
    c.add_type(types[t][0], types[t][1], types[t][2], types[t][3], types[t][4], types[t][5], 6, 5);
    c.iter_cap = cap;
    return c;
  endfunction

  // Types of the twelve-type code picked by index, in the order given.
  static function ajk_code two_row_types(string name, int picks[$], int cap = 20);
    ajk_code c = two_row_base(name);
    int types[12][6];
    twelve_types(types);
    foreach (picks[n]) begin
      int t = picks[n];
      c.add_type(types[t][0], types[t][1], types[t][2], types[t][3], types[t][4], types[t][5],
                 6 + n, 12 - n);
    end
    c.iter_cap = cap;
    return c;
  endfunction

  // Six cross-row types of rows 0 and 1 at adjacent indices: two full passes with three engines.
  static function ajk_code cross_row_passes(int cap = 20);
    return two_row_types("cross_row_passes", '{2, 3, 4, 5, 6, 7}, cap);
  endfunction

  // A same-row type between types of rows 0 and 1 closes the open pass, so the cross-row types
  // run as passes of two and three around it in every build with two engines or more.
  static function ajk_code pass_break(int cap = 20);
    return two_row_types("pass_break", '{2, 3, 0, 4, 5, 6, 10}, cap);
  endfunction

  // Four types of the two-row code that share slots, so that a column sits in several clusters
  // of several types.
  static function ajk_code overlapping(int cap = 20);
    ajk_code c = two_row_base("overlapping");
    c.add_type(0, 0, 0, 2, 1, 3, 10, 8);
    c.add_type(0, 1, 0, 2, 0, 2, 10, 8);
    c.add_type(0, 1, 0, 2, 1, 3, 10, 8);
    c.add_type(1, 1, 0, 2, 1, 3, 10, 8);
    c.iter_cap = cap;
    return c;
  endfunction

  static function ajk_code cross_row(int cap = 20);
    ajk_code c = two_row_base("cross_row");
    c.add_type(0, 1, 1, 3, 0, 2, 16, 12);
    c.iter_cap = cap;
    return c;
  endfunction

  // Block 0 = 1 + x^6, so the type with delta x^6 is its own mirror.
  static function ajk_code self_mirror(int cap = 20);
    ajk_code c = new("self_mirror");
    c.set_geometry(12, 6, 1, 3);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 6, 0);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 0, 1);
    c.add_slot(0, 1, 0, 2);
    c.add_slot(0, 2, 0, 0);
    c.add_type(0, 0, 1, 0, 0, 1, 8, 16);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  // Lift 6 x 6, four rows and eight block columns (144 checks, 288 columns) with sixteen legal
  // types, all cross-row.
  static function ajk_code sixteen_type(int cap = 20);
    ajk_code c = new("sixteen_type");
    int slots[4][8][2] = '{
        '{'{3, 5}, '{4, 3}, '{2, 3}, '{0, 0}, '{0, 1}, '{2, 5}, '{1, 2}, '{0, 3}},
        '{'{2, 1}, '{4, 0}, '{3, 3}, '{3, 3}, '{1, 0}, '{5, 1}, '{3, 5}, '{5, 5}},
        '{'{3, 0}, '{3, 0}, '{5, 4}, '{3, 1}, '{1, 4}, '{1, 2}, '{2, 5}, '{0, 4}},
        '{'{0, 4}, '{1, 5}, '{0, 2}, '{1, 0}, '{4, 0}, '{4, 0}, '{3, 3}, '{3, 5}}
    };
    int types[16][6] = '{
        '{0, 1, 0, 7, 0, 7},
        '{0, 2, 0, 7, 0, 7},
        '{0, 2, 1, 5, 1, 5},
        '{0, 2, 2, 3, 2, 3},
        '{0, 2, 4, 6, 4, 6},
        '{0, 3, 1, 7, 1, 7},
        '{0, 3, 2, 4, 2, 4},
        '{0, 3, 5, 6, 5, 6},
        '{1, 2, 0, 7, 0, 7},
        '{1, 2, 1, 6, 1, 6},
        '{1, 2, 2, 5, 2, 5},
        '{1, 2, 3, 4, 3, 4},
        '{1, 3, 0, 3, 0, 3},
        '{1, 3, 1, 2, 1, 2},
        '{2, 3, 0, 5, 0, 5},
        '{2, 3, 1, 3, 1, 3}
    };
    c.set_geometry(6, 6, 4, 8);
    for (int r = 0; r < 4; r++) begin
      for (int k = 0; k < 8; k++) c.add_slot(r, k, slots[r][k][0], slots[r][k][1]);
    end
    for (int t = 0; t < 16; t++)
    c.add_type(types[t][0], types[t][1], types[t][2], types[t][3], types[t][4], types[t][5],
               4 + t % 8, 3 + t % 5);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  // 12 x 12 folds into two words; one same-row type as in cluster_one.
  static function ajk_code lift_max(int cap = 20, bit with_type = 0);
    ajk_code c = new(with_type ? "lift_max_cluster" : "lift_max");
    c.set_geometry(12, 12, 1, 2);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 2, 0);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 5, 1);
    c.add_slot(0, 1, 7, 3);
    if (with_type) c.add_type(0, 0, 1, 2, 0, 1, 8, 16);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  // 11 x 11 fills the 121 lanes in one word.
  static function ajk_code lift_11x11(int cap = 20);
    ajk_code c = new("lift_11x11");
    c.set_geometry(11, 11, 1, 2);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 3, 1);
    c.add_slot(0, 0, 0, 7);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 1, 4);
    c.add_slot(0, 1, 9, 10);
    c.set_priors(37);
    c.iter_cap = cap;
    return c;
  endfunction

  static function ajk_code plain_9x9(int cap = 20);
    ajk_code c = new("plain_9x9");
    c.set_geometry(9, 9, 1, 3);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 0, 1);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 2, 3);
    c.add_slot(0, 1, 5, 1);
    c.add_slot(0, 2, 0, 0);
    c.prior[0] = 40;
    c.prior[1] = 40;
    c.prior[2] = 30;
    c.iter_cap = cap;
    return c;
  endfunction

  // Lift 1: H is a plain 4 x 8 matrix.
  static function ajk_code lift_one(int cap = 20);
    ajk_code c = new("lift_one");
    int cols[4][5] = '{'{0, 1, 2, 3, 4}, '{2, 3, 5, 6, -1}, '{0, 4, 6, 7, -1}, '{1, 3, 5, 7, -1}};
    c.set_geometry(1, 1, 4, 8);
    for (int r = 0; r < 4; r++) begin
      for (int k = 0; k < 5; k++) if (cols[r][k] >= 0) c.add_slot(r, cols[r][k], 0, 0);
    end
    c.set_priors(20);
    c.iter_cap = cap;
    return c;
  endfunction

  // Adds a candidate type while the code has fewer than want, and keeps it if the code commits.
  static function void try_type(ajk_code c, int candidate[6], int want);
    if (c.type_count >= want) return;
    c.add_type(candidate[0], candidate[1], candidate[2], candidate[3], candidate[4], candidate[5],
               $urandom_range(24, 0) - 8, $urandom_range(24, 0) - 8);
    if (c.commit_error(1) != AJK_ERR_NONE) c.type_count--;
  endfunction

  // A random cluster code: small lifts make equal monomial differences, and so 4-cycles,
  // likely. Types are drawn from the legal candidates until the requested number commits.
  static function ajk_code random_cluster(string name);
    ajk_code c;
    int found[$][6];
    bit fill = $urandom_range(1, 0);
    forever begin
      int l = $urandom_range(12, 2);
      int m = $urandom_range(6, 1);
      int rows = $urandom_range(2, 1);
      int cols = $urandom_range(4, 2);
      int want;
      c = new(name);
      if (l * m * rows > 144 || l * m * cols > 288) continue;
      c.set_geometry(l, m, rows, cols);
      for (int r = 0; r < rows; r++) begin
        int d = $urandom_range(7, 4);
        for (int k = 0; k < d; k++)
        c.add_slot(r, $urandom_range(cols - 1, 0), $urandom_range(l - 1, 0), $urandom_range(m - 1, 0
                   ));
      end
      if (c.commit_error(1) != AJK_ERR_NONE) continue;
      c.candidate_types(found);
      if (found.size() == 0) continue;
      found.shuffle();
      want = $urandom_range(6, fill ? 2 : 1);

      // Half the codes start with at least two types of one row pair at adjacent indices, so
      // that the types fill cluster passes. The rest are drawn in any order.
      if (fill) begin
        int pair[2] = '{found[0][0], found[0][1]};
        foreach (found[n]) begin
          if (found[n][0] == pair[0] && found[n][1] == pair[1]) try_type(c, found[n], want);
        end
        if (c.type_count < 2) continue;
      end
      foreach (found[n]) try_type(c, found[n], want);
      for (int g = 0; g < 8; g++) c.prior[g] = $urandom_range(80, 8);
      c.iter_cap = $urandom_range(20, 4);
      c.damping  = $urandom_range(8, 0);
      c.layered  = $urandom_range(1, 0);
      return c;
    end
  endfunction

  // A plain code of random geometry and slots that passes every commit rule.
  static function ajk_code random_plain(string name);
    ajk_code c;
    int lifts[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12};
    forever begin
      int l = lifts[$urandom_range(11, 0)];
      int m = lifts[$urandom_range(11, 0)];
      int rows;
      int cols;
      c = new(name);
      if (l * m > 144) continue;
      rows = $urandom_range(4, 1);
      cols = $urandom_range(8, 1);
      while (rows * l * m > 144 && rows > 1) rows--;
      while (cols * l * m > 288 && cols > 1) cols--;
      c.set_geometry(l, m, rows, cols);
      for (int r = 0; r < rows; r++) begin
        int d = $urandom_range(8, 1);
        for (int k = 0; k < d; k++)
        c.add_slot(r, $urandom_range(cols - 1, 0), $urandom_range(l - 1, 0), $urandom_range(m - 1, 0
                   ));
      end
      for (int g = 0; g < 8; g++) c.prior[g] = $urandom_range(80, 8);
      c.iter_cap = $urandom_range(30, 1);
      c.damping  = $urandom_range(15, 0);
      c.layered  = $urandom_range(1, 0);
      if (c.commit_error(1) == AJK_ERR_NONE) return c;
    end
  endfunction
endclass
