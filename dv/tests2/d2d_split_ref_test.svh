// Reference split against cases worked by hand from the split rules

class d2d_split_ref_test extends kpc_tb2_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_split_ref_test");
  endfunction

  function void one(real s, real gp, real dp, real gs, real ds, int unsigned wp, int unsigned ws, real want, bit oversub);
    kpc_split_in_t in;
    kpc_split_out_t out;
    in.socket = w(s);
    in.guar_primary = w(gp);
    in.demand_primary = w(dp);
    in.guar_secondary = w(gs);
    in.demand_secondary = w(ds);
    in.weight_primary = wp;
    in.weight_secondary = ws;
    out = kpc_split_ref::split(in);
    check(out.grant >= w(want) - 1.0 && out.grant <= w(want) + 1.0 && out.oversub == oversub &&
          out.primary + out.grant == real'(in.socket),
          $sformatf("%s: grant %0.3f W oversub %0b, expected %0.3f W oversub %0b", kpc_split_ref::image(in),
                    out.grant / 1024.0, out.oversub, want, oversub));
  endfunction

  virtual task run();
    progress("reference split on worked cases");
    one(100.0, 25.0, 30.0, 25.0, 110.0, 1, 1, 70.0, 1'b0);
    one(60.0, 25.0, 30.0, 25.0, 110.0, 1, 1, 30.0, 1'b0);
    one(100.0, 50.0, 85.0, 50.0, 90.0, 1, 1, 50.0, 1'b0);
    one(100.0, 70.0, 90.0, 50.0, 70.0, 1, 1, 100.0 * 50.0 / 120.0, 1'b1);
    one(100.0, 20.0, 40.0, 20.0, 40.0, 1, 1, 50.0, 1'b0);
    one(100.0, 10.0, 100.0, 10.0, 100.0, 3, 1, 30.0, 1'b0);
    one(100.0, 10.0, 20.0, 10.0, 100.0, 3, 1, 80.0, 1'b0);
    one(100.0, 10.0, 20.0, 10.0, 20.0, 3, 1, 35.0, 1'b0);
    one(100.0, 40.0, 10.0, 20.0, 100.0, 1, 1, 60.0, 1'b0);
    one(100.0, 0.0, 0.0, 0.0, 0.0, 1, 2, 200.0 / 3.0, 1'b0);
    $display("FIGURE reference split: %0d worked cases, %0d errors", checks, errors);
  endtask
endclass
