// Prediction settings written in the middle of load steps, droops and releases

`include "ind_pred_common.svh"

class ind_pred_writes extends ind_pred_base;
  int unsigned writes[string];
  int unsigned held_writes = 0;
  bit running = 1'b0;
  logic [31:0] dom_pred[MaxDomains] = '{default: 32'h204E_0040};
  int unsigned write_lead = 0;

  localparam logic [31:0] TableLevel1At8 = 32'h0000_08A8;
  localparam logic [31:0] TableLevel1At9 = 32'h0000_08A9;

  function new(kpc_env env);
    super.new(env, "ind_pred_writes");
  endfunction

  // A domain with a dispatch pin below 15 at the moment of the write
  function bit any_limited();
    foreach (env.vif.core_out[c]) if (env.vif.core_out[c].dispatch < 15) return 1'b1;
    return 1'b0;
  endfunction

  // One setting written with a random legal value
  task automatic random_write();
    int unsigned pick = $urandom_range(0, 6);
    int unsigned d = $urandom_range(0, MaxDomains - 1);
    logic [31:0] v;
    string what;
    bit held = any_limited();
    case (pick)
      0: begin
        int unsigned fast = $urandom_range(0, 4);
        v = {20'h0, 4'($urandom_range(fast + 1, 8)), 5'h0, 3'(fast)};
        wr(RegPredShift, v);
        what = "shifts";
      end
      1: begin
        v = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 255);
        wr(RegPredMask, v);
        what = "mask length";
      end
      2: begin
        v = {20'h0, 4'($urandom_range(0, 10)), 4'($urandom_range(4, 13)), 4'($urandom_range(8, 15))};
        wr(RegPredDisp, v);
        what = "table";
      end
      6: begin
        v = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 24);
        wr(RegRampInterval, v);
        what = "ramp interval";
      end
      default: begin
        logic [31:0] old_v = dom_pred[d];
        int unsigned hold = old_v[15:0], thr = old_v[25:16], entry = old_v[29:28];
        case (pick)
          3: begin
            thr = $urandom_range(0, 140);
            what = "threshold";
          end
          4: begin
            entry = $urandom_range(0, 3);
            what = "entry";
          end
          default: begin
            hold = $urandom_range(0, 120);
            what = "hold";
          end
        endcase
        v = pred_word(hold, thr, entry);
        wr(dom_addr(d, DomPred), v);
        dom_pred[d] = v;
      end
    endcase
    if (writes.exists(what)) writes[what]++;
    else writes[what] = 1;
    if (held) held_writes++;
  endtask

  // Step domain 0 from 1 to 15 slots from a rest reached the same way every time, and return the
  // first cycle after the step with every pin of the domain at or below 9 and the highest pin then.
  // With seen_at above 0, the level-1 limit is written from 8 to 9 so that the units see it from
  // cycle step + seen_at, and seen returns the cycle they do.
  task automatic table_step(int unsigned seen_at, output int first_low, output int unsigned low_pin,
                            output longint unsigned seen);
    longint unsigned step;
    int low_at = -1;
    int unsigned pin = 15;
    longint unsigned seen_cycle = 0;

    // Settle the averages from below, so that they rest at the same values
    wr(RegPredDisp, TableLevel1At8);
    load_step(0, 3, 0, 0, 0);
    env.wait_cycles(400);
    load_step(0, 3, 1, 1, 0);
    env.wait_cycles(300);

    // Step, and write the table while the pins are watched
    @(negedge env.vif.clk);
    step = env.vif.cycle;
    load_step(0, 3, 1, 15, 0);
    fork
      begin
        if (seen_at > 0) begin
          while (env.vif.cycle + write_lead + 3 < step + seen_at) @(negedge env.vif.clk);
          wr(RegPredDisp, TableLevel1At9);
          seen_cycle = env.axi.last_write.hs_cycle + 3;
        end
      end
      begin
        for (int n = 0; n < 40 && low_at < 0; n++) begin
          @(negedge env.vif.clk);
          if (env.vif.core_out[0].dispatch <= 9 && env.vif.core_out[1].dispatch <= 9 &&
              env.vif.core_out[2].dispatch <= 9 && env.vif.core_out[3].dispatch <= 9) begin
            low_at = int'(env.vif.cycle - step);
            pin = 0;
            for (int c = 0; c < 4; c++) if (env.vif.core_out[c].dispatch > pin) pin = env.vif.core_out[c].dispatch;
          end
        end
      end
    join
    load_step(0, 3, 15, 0, 0);
    first_low = low_at;
    low_pin = pin;
    seen = (seen_cycle > step) ? seen_cycle - step : 0;
  endtask

  // Level-1 limit written from 8 to 9 around the cycle in which the level register takes level 1.
  // The pins must take the limit of the cycle before them, the new one when the write is seen in
  // that cycle.
  task automatic table_at_entry();
    int first_low;
    int unsigned low_pin, hits = 0;
    longint unsigned seen, moved;
    int unsigned delay_max = env.axi.valid_delay_max;
    int order = env.axi.write_order;

    wr(RegPredShift, 32'h0000_0502);
    wr(RegRampInterval, 6);
    wr(dom_addr(0, DomPred), pred_word(40, 78, 1));

    // Fix the write timing and measure the lead from a call to its handshake
    env.axi.valid_delay_max = 0;
    env.axi.write_order = 2;
    for (int k = 0; k < 2; k++) begin
      longint unsigned c0;
      @(negedge env.vif.clk);
      c0 = env.vif.cycle;
      wr(RegPredDisp, TableLevel1At8);
      check(k == 0 || env.axi.last_write.hs_cycle - c0 == write_lead,
            $sformatf("write lead not repeatable: %0d then %0d cycles", write_lead,
                      env.axi.last_write.hs_cycle - c0));
      write_lead = int'(env.axi.last_write.hs_cycle - c0);
    end

    // Step without a write for the cycle at which the pins take the limit
    table_step(0, first_low, low_pin, seen);
    progress($sformatf("table write sweep: pins at %0d, %0d cycles after the step, write lead %0d cycles",
                       low_pin, first_low, write_lead));
    check(first_low > 4 && low_pin == 8, $sformatf("step without a write: pins at %0d, %0d cycles after the step",
                                                   low_pin, first_low));
    env.flush();
    moved = pm.moved_limits;

    // Sweep the write over the cycles around the entry
    for (int offset = -2; offset <= 2 && first_low > 4; offset++) begin
      int low_again;
      table_step(first_low - 1 + offset, low_again, low_pin, seen);
      progress($sformatf("table write seen %0d cycles after the step: pins at %0d, %0d cycles after the step",
                         seen, low_pin, low_again));
      if (low_again < 0 || seen == 0) begin
        check(1'b0, $sformatf("table write sweep offset %0d: no pin low or no write", offset));
        continue;
      end
      if (seen == longint'(low_again - 1)) hits++;
      check(low_pin == ((seen <= longint'(low_again - 1)) ? 9 : 8),
            $sformatf("table write seen %0d cycles after the step: pins at %0d %0d cycles after it", seen, low_pin,
                      low_again));
      env.wait_cycles(100);
    end
    env.axi.valid_delay_max = delay_max;
    env.axi.write_order = order;
    load_step(0, 3, 1, 1, 0);
    env.wait_cycles(700);
    wr(RegPredDisp, 32'h0000_08AC);
    env.flush();
    progress($sformatf("%0d table writes seen in the cycle the level register took the entry, %0d limits moved in the model",
                       hits, pm.moved_limits - moved));
    check(hits > 0, "no table write seen in the cycle the level register took the entry");
    check(pm.moved_limits > moved, "the model saw no limit move while a trigger waited");
  endtask

  // Forced droops on random cores, so that stretch falls start masks
  task automatic droop_gen();
    while (running) begin
      int unsigned c = $urandom_range(0, MaxCores - 1);
      env.det[c].force_count = count_for_level($urandom_range(1, 3));
      env.wait_cycles($urandom_range(5, 60));
      env.det[c].force_count = 63;
      env.wait_cycles($urandom_range(100, 400));
    end
  endtask

  virtual task run();
    int unsigned rounds = 16;
    void'($value$plusargs("ROUNDS=%d", rounds));
    mode_action = 2;
    ramp_interval = 6;
    pred_setup(1'b0, 1'b1, 2, 20, 27);
    running = 1'b1;
    fork
      droop_gen();
    join_none

    for (int k = 0; k < int'(rounds); k++) begin
      int unsigned d = $urandom_range(0, 4);
      int unsigned first = 4 * d + $urandom_range(0, 1);
      int unsigned last = 4 * d + $urandom_range(2, 3);
      load_step(first, last, $urandom_range(0, 4), $urandom_range(11, 15), $urandom_range(0, 30));

      // Writes in the rise, while held and in the release
      env.wait_cycles($urandom_range(0, 12));
      random_write();
      env.wait_cycles($urandom_range(0, 60));
      random_write();
      env.wait_cycles($urandom_range(20, 150));
      random_write();
      load_step(first, last, env.core[first].demand, $urandom_range(0, 4), $urandom_range(0, 30));
      env.wait_cycles($urandom_range(0, 80));
      random_write();
      env.wait_cycles($urandom_range(200, 500));
      pred_progress($sformatf("round %0d", k));
    end
    running = 1'b0;
    env.wait_cycles(500);

    // Entry written below a held level, then the domain over its threshold again
    wr(RegPredDisp, 32'h0000_08AC);
    wr(dom_addr(0, DomPred), pred_word(300, 78, 3));
    load_step(0, 3, 1, 15, 0);
    env.wait_cycles(30);
    wr(dom_addr(0, DomPred), pred_word(300, 78, 1));
    load_step(0, 3, 15, 1, 0);
    env.wait_cycles(60);
    load_step(0, 3, 1, 15, 0);
    env.wait_cycles(40);
    for (int c = 0; c < 4; c++)
      check(env.vif.core_out[c].dispatch == 4'd8, $sformatf("core %0d dispatch %0d with level 3 held after the entry was written to 1",
                                                           c, env.vif.core_out[c].dispatch));
    load_step(0, 3, 15, 1, 0);
    env.wait_cycles(1200);

    // Entry written to 0 while level 2 is held and the domain is still over its threshold
    wr(dom_addr(0, DomPred), pred_word(200, 78, 2));
    load_step(0, 3, 1, 15, 0);
    env.wait_cycles(12);
    wr(dom_addr(0, DomPred), pred_word(200, 78, 0));
    env.wait_cycles(40);
    for (int c = 0; c < 4; c++)
      check(env.vif.core_out[c].dispatch == 4'd10, $sformatf("core %0d dispatch %0d with level 2 held after the entry was written to 0",
                                                            c, env.vif.core_out[c].dispatch));
    load_step(0, 3, 15, 1, 0);
    env.wait_cycles(800);
    env.flush();
    for (int c = 0; c < 4; c++)
      check(env.vif.core_out[c].dispatch == 4'd15, $sformatf("core %0d dispatch %0d after the release with the entry at 0",
                                                            c, env.vif.core_out[c].dispatch));

    // Entry raised while the domain is over its threshold, by one level and by two. Levels 1 and 2
    // keep the pins at 15, so that the slots and the rise stay high until level 3.
    wr(RegPredShift, 32'h0000_0502);
    wr(RegPredDisp, 32'h0000_08FF);
    wr(dom_addr(0, DomPred), pred_word(200, 78, 1));
    load_step(0, 3, 1, 15, 0);
    env.wait_cycles(6);
    wr(dom_addr(0, DomPred), pred_word(200, 78, 2));
    env.wait_cycles(4);
    wr(dom_addr(0, DomPred), pred_word(200, 78, 3));
    env.wait_cycles(20);
    for (int c = 0; c < 4; c++)
      check(env.vif.core_out[c].dispatch == 4'd8, $sformatf("core %0d dispatch %0d after the entry was raised from 1 through 2 to 3",
                                                           c, env.vif.core_out[c].dispatch));
    load_step(0, 3, 15, 1, 0);
    env.wait_cycles(900);
    wr(dom_addr(0, DomPred), pred_word(200, 78, 1));
    load_step(0, 3, 1, 15, 0);
    env.wait_cycles(6);
    wr(dom_addr(0, DomPred), pred_word(200, 78, 3));
    env.wait_cycles(20);
    for (int c = 0; c < 4; c++)
      check(env.vif.core_out[c].dispatch == 4'd8, $sformatf("core %0d dispatch %0d after the entry was raised from 1 to 3",
                                                           c, env.vif.core_out[c].dispatch));
    load_step(0, 3, 15, 1, 0);
    env.wait_cycles(900);
    wr(RegPredDisp, 32'h0000_08AC);
    env.flush();
    progress($sformatf("%0d raises of a held level", pm.raises));
    check(pm.raises >= 3, $sformatf("only %0d raises of a held level", pm.raises));

    table_at_entry();

    progress($sformatf("%0d domain-cycles over the threshold with the entry below the held level", pm.over_below_entry));
    check(pm.over_below_entry > 0, "no domain was over its threshold with its entry below the held level");

    begin
      string s = "";
      foreach (writes[w]) s = {s, $sformatf(" %s %0d", w, writes[w])};
      progress($sformatf("writes:%s, %0d of them with a dispatch pin held below 15", s, held_writes));
    end
    check(held_writes >= rounds, $sformatf("only %0d writes met a held limit", held_writes));
    check(writes.size() == 7, $sformatf("only %0d kinds of setting written", writes.size()));
    check(pm.stretch_starts > 0 && pm.disp_starts > 0, $sformatf("mask starts: %0d by stretch, %0d by limit rises",
                                                                 pm.stretch_starts, pm.disp_starts));
    pred_final(rounds / 2, 200);
  endtask
endclass
