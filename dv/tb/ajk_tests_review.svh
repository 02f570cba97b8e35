// Cases from the review of the parallel cluster engines, each checked bit-exact against the model.

// Same-row types on a lift that folds into two words, so that every engine of a pass crosses
// the word boundary of the prefix read-ahead and takes its entries at the two-word numbering.
class ajk_test_review_fold2_engines extends ajk_test;
  function new(ajk_env env);
    super.new("review_fold2_engines", env);
  endfunction

  static function ajk_code base(string name, int m);
    ajk_code c = new(name);
    c.set_geometry(12, m, 1, 2);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 0, 1);
    c.add_slot(0, 0, 0, 2);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 0, 6);
    c.add_slot(0, 1, 6, 0);
    c.set_priors(37);
    return c;
  endfunction

  // Adds legal types in the order found until the code holds want of them.
  static function void add_types(ajk_code c, int want);
    int found[$][6];
    c.candidate_types(found);
    foreach (found[n]) begin
      if (c.type_count >= want) break;
      c.add_type(found[n][0], found[n][1], found[n][2], found[n][3], found[n][4], found[n][5],
                 10 + n % 5, 6 + n % 7);
      if (c.commit_error(1) != AJK_ERR_NONE) c.type_count--;
    end
  endfunction

  task run_code(ajk_code code);
    $display("[%0d] %s", env.cycle(), code.describe());
    $display("  flooding passes of %0d engines, types each: %s", env.engines,
             code.pass_text(env.engines));
    decode_random(code, 6, 5_000, 40_000);
  endtask

  virtual task body();
    int lifts[2] = '{12, 11};
    if (!env.cluster_built) return;
    foreach (lifts[n]) begin
      for (int want = 2; want <= 5; want += 3) begin
        ajk_code code = base($sformatf("fold2_12x%0d_%0d", lifts[n], want), lifts[n]);
        ajk_code layered;
        add_types(code, want);
        code.iter_cap = 12;
        run_code(code);
        layered = code.copy({code.name, "_layered"});
        layered.layered = 1;
        run_code(layered);
      end
    end
  endtask
endclass
