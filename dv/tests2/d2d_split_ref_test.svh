// Reference split against cases worked by hand from the split rules

class d2d_split_ref_test extends kpc_tb2_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_split_ref_test");
  endfunction

  // Check one split, inputs and the expected grant in LSB. The rounding of
  // the common fraction is not specified, so an oversubscribed grant may
  // differ by 1 LSB.
  function void one(longint s, longint gp, longint dp, longint gs, longint ds, int unsigned wp, int unsigned ws,
                    longint want, bit oversub);
    kpc_split_in_t in;
    kpc_split_out_t out;
    longint slack = oversub ? 1 : 0;
    in.socket = s;
    in.guar_primary = gp;
    in.demand_primary = dp;
    in.guar_secondary = gs;
    in.demand_secondary = ds;
    in.weight_primary = wp;
    in.weight_secondary = ws;
    out = kpc_split_ref::split(in);
    check(out.grant >= real'(want - slack) && out.grant <= real'(want + slack) && out.oversub == oversub &&
          out.primary + out.grant == real'(s),
          $sformatf("%s: grant %0d LSB (%0.3f W), primary %0d LSB, oversub %0b, expected grant %0d LSB (%0.3f W), primary %0d LSB, oversub %0b",
                    kpc_split_ref::image(in), longint'(out.grant), out.grant / 1024.0, longint'(out.primary), out.oversub,
                    want, watts(want), s - want, oversub));
  endfunction

  virtual task run();
    progress("reference split on worked cases, equal and unequal weights");
    one(w(100), w(25), w(30), w(25), w(110), 1, 1, w(70), 1'b0);
    one(w(60), w(25), w(30), w(25), w(110), 1, 1, w(30), 1'b0);
    one(w(100), w(50), w(85), w(50), w(90), 1, 1, w(50), 1'b0);
    one(w(100), w(20), w(40), w(20), w(40), 1, 1, w(50), 1'b0);
    one(w(100), w(10), w(100), w(10), w(100), 3, 1, w(30), 1'b0);
    one(w(100), w(10), w(20), w(10), w(100), 3, 1, w(80), 1'b0);
    one(w(100), w(10), w(20), w(10), w(20), 3, 1, w(35), 1'b0);
    one(w(100), w(40), w(10), w(20), w(100), 1, 1, w(60), 1'b0);
    // 102400 x 2 / 3 = 68266.67
    one(w(100), 0, 0, 0, 0, 1, 2, 68266, 1'b0);

    progress("weights 1/0, the secondary takes only what the primary leaves");
    one(w(100), w(10), w(80), w(10), w(80), 1, 0, w(20), 1'b0);
    one(w(100), w(10), w(120), w(10), w(80), 1, 0, w(10), 1'b0);
    one(w(100), 0, w(30), 0, w(80), 1, 0, w(70), 1'b0);
    one(w(100), 0, w(80), 0, w(30), 1, 0, w(20), 1'b0);
    one(w(100), w(10), w(30), w(10), w(20), 1, 0, w(20), 1'b0);
    one(w(100), w(60), w(90), w(40), w(70), 1, 0, w(40), 1'b0);

    progress("weights 0/1, the primary takes only what the secondary leaves");
    one(w(100), w(10), w(120), w(10), w(120), 0, 1, w(90), 1'b0);
    one(w(100), 0, w(80), 0, w(80), 0, 1, w(80), 1'b0);
    one(w(100), 0, w(80), 0, w(30), 0, 1, w(30), 1'b0);
    one(w(100), 0, w(30), 0, w(80), 0, 1, w(80), 1'b0);
    one(w(100), w(10), w(30), w(10), w(20), 0, 1, w(70), 1'b0);

    progress("weights 0/0 count as 1/1, the secondary's half rounded down");
    one(w(100), w(10), w(100), w(10), w(100), 0, 0, w(50), 1'b0);
    one(102401, 0, w(80), 0, w(80), 0, 0, 51200, 1'b0);
    one(w(100), 0, w(30), 0, w(80), 0, 0, w(70), 1'b0);
    one(w(100), 0, w(80), 0, w(30), 0, 0, w(30), 1'b0);
    one(w(100), w(10), w(30), w(10), w(20), 0, 0, w(45), 1'b0);
    // 20480 + 51201 / 2 rounded down
    one(102401, w(10), w(30), w(10), w(20), 0, 0, 46080, 1'b0);

    progress("weights 255/1");
    // 100000 / 256 = 390.6
    one(100000, 0, 100000, 0, 100000, 255, 1, 390, 1'b0);
    one(100000, 0, 200000, 0, 200, 255, 1, 200, 1'b0);
    one(100000, 0, 50000, 0, 100000, 255, 1, 50000, 1'b0);
    // 20000 + 50000 / 256 = 20195.3
    one(100000, 0, 30000, 0, 20000, 255, 1, 20195, 1'b0);

    progress("weights 1/255");
    // 100000 x 255 / 256 = 99609.4
    one(100000, 0, 100000, 0, 100000, 1, 255, 99609, 1'b0);
    // 3001 + 95999 x 255 / 256 = 3001 + 95624.0
    one(100000, 1000, 100000, 3001, 100000, 1, 255, 98625, 1'b0);
    one(100000, 0, 200, 0, 200000, 1, 255, 99800, 1'b0);
    one(100000, 0, 100000, 0, 50000, 1, 255, 50000, 1'b0);
    // 20000 + 50000 x 255 / 256 = 20000 + 49804.7
    one(100000, 0, 30000, 0, 20000, 1, 255, 69804, 1'b0);

    progress("guarantees above S, cut by a common fraction whatever the weights and demands");
    // 102400 x 50 / 120 = 42666.7
    one(w(100), w(70), w(90), w(50), w(70), 1, 1, 42666, 1'b1);
    one(w(100), w(70), w(90), w(50), w(70), 1, 0, 42666, 1'b1);
    one(w(100), w(70), w(20), w(50), w(200), 0, 1, 42666, 1'b1);
    one(w(100), w(70), w(70), w(50), w(50), 255, 1, 42666, 1'b1);
    // 100000 x 50001 / 120001 = 41667.2
    one(100000, 70000, 70000, 50001, 90000, 0, 0, 41667, 1'b1);
    // Guarantees that just fit are not oversubscribed
    one(w(100), w(60), w(90), w(40), w(90), 0, 1, w(40), 1'b0);
    $display("FIGURE reference split: %0d worked cases, %0d errors", checks, errors);
  endtask
endclass
