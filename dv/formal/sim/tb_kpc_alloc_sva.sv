// Allocator conservation properties in simulation

module tb_kpc_alloc_sva;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;

  localparam int unsigned NumPart = 2;
  localparam int unsigned NumCore = 2;
  localparam int unsigned NumAllocs = 300;
  localparam int unsigned BoundCycles = 2000;
  localparam logic [3:0] StDomain = 4'd11;

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore, NumPart);

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  tick_t                    tick = '0;
  glob_regs_t               glob = '0;
  part_regs_t [NumPart-1:0] part = '0;
  part_idx_t  [NumCore-1:0] core_map = '0;
  pwr_t                     plat_limit = '0;
  logic                     avg_valid = 1'b0;
  pwr_core_t  [NumCore-1:0] core_avg = '0;
  pwr_t       [        0:0] dom_cap = '0;
  pwr_t       [        0:0] dom_sust_pwr = '0;
  pwr_core_t  [NumCore-1:0] core_leak = '0;
  logic                     busy;
  logic                     done;
  pwr_t       [NumPart-1:0] part_budget;
  pwr_core_t  [NumCore-1:0] core_budget;
  logic                     socket_oversub;
  logic       [        0:0] dom_oversub;
  logic                     map_error;

  always #5 clk = ~clk;

  kpc_alloc #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tick_i          (tick),
      .glob_i          (glob),
      .part_i          (part),
      .core_map_i      (core_map),
      .plat_pwr_limit_i(plat_limit),
      .avg_valid_i     (avg_valid),
      .core_avg_i      (core_avg),
      .dom_cap_i       (dom_cap),
      .dom_sust_pwr_i  (dom_sust_pwr),
      .core_leak_i     (core_leak),
      .die_limit_i     ('1),
      .cut_i           (1'b0),
      .busy_o          (busy),
      .done_o          (done),
      .cut_done_o      (),
      .part_budget_o   (part_budget),
      .core_budget_o   (core_budget),
      .socket_oversub_o(socket_oversub),
      .dom_oversub_o   (dom_oversub),
      .map_error_o     (map_error),
      .claim_guar_o    (),
      .claim_total_o   ()
  );

  // Record the limit and the cap of the running allocation
  logic start_q = 1'b0;
  pwr_t plat_q = '0;
  pwr_t limit_q = '0;
  pwr_t cap_q = '0;
  pwr_t sust_q = '0;
  logic ran_q = 1'b0;

  always_ff @(posedge clk) begin
    start_q <= tick.period && glob.cap_en && rst_n;
    if (!rst_n) begin
      ran_q <= 1'b0;
    end else begin
      if (tick.period && glob.cap_en) plat_q <= plat_limit;
      if (start_q) begin
        ran_q   <= 1'b1;
        limit_q <= (glob.socket_limit < plat_q) ? glob.socket_limit : plat_q;
        cap_q   <= dom_cap[0];
        sust_q  <= dom_sust_pwr[0];
      end
    end
  end

  // Form the floor claims of the specification
  pwr_t [NumPart-1:0] claim;
  logic [PwrW+1:0] claim_sum;
  logic claims_fit;

  always_comb begin
    claim_sum = '0;
    for (int unsigned p = 0; p < NumPart; p++) begin
      logic has_core;
      pwr_t demand;
      has_core = 1'b0;
      for (int unsigned c = 0; c < NumCore; c++) begin
        if (int'(core_map[c]) == int'(p)) has_core = 1'b1;
      end
      demand   = (int'(p) < int'(glob.parts_in_use) && has_core) ? part[p].demand : '0;
      claim[p] = (demand < part[p].guarantee) ? demand : part[p].guarantee;
      if (glob.policy == PolicyHardCap && part[p].cap < claim[p]) claim[p] = part[p].cap;
      claim_sum = claim_sum + (PwrW + 2)'(claim[p]);
    end
  end

  assign claims_fit = claim_sum <= (PwrW + 2)'(limit_q);

  // Sum the published budgets and the domain bound
  logic [PwrW+1:0] socket_sum;
  logic [NumPart-1:0][PwrW+1:0] part_sum;
  logic [PwrW+1:0] dom_sum;
  logic [PwrW+1:0] dom_bound;
  logic stray;

  // Bound a domain by max(C, min(Q, max(C, S)))
  function automatic logic [PwrW+1:0] bound(input logic [PwrW+1:0] guar, input pwr_t cap,
                                            input pwr_t sust);
    logic [PwrW+1:0] rail;
    logic [PwrW+1:0] value;
    rail  = (cap > sust) ? (PwrW + 2)'(cap) : (PwrW + 2)'(sust);
    value = (guar < rail) ? guar : rail;
    return ((PwrW + 2)'(cap) > value) ? (PwrW + 2)'(cap) : value;
  endfunction

  always_comb begin
    logic [PwrW+1:0] guar_sum;
    socket_sum = (PwrW + 2)'(u_dut.unmapped_res_q);
    part_sum   = '0;
    dom_sum    = '0;
    guar_sum   = '0;
    stray      = 1'b0;
    for (int unsigned p = 0; p < NumPart; p++) begin
      socket_sum = socket_sum + (PwrW + 2)'(part_budget[p]);
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      dom_sum  = dom_sum + (PwrW + 2)'(core_budget[c]);
      guar_sum = guar_sum + (PwrW + 2)'(u_dut.core_guar[c]);
      if (int'(core_map[c]) < NumPart && int'(core_map[c]) < int'(glob.parts_in_use)) begin
        part_sum[core_map[c]] = part_sum[core_map[c]] + (PwrW + 2)'(core_budget[c]);
      end else if (core_budget[c] != '0) begin
        stray = 1'b1;
      end
    end
    dom_bound = bound(guar_sum, cap_q, sust_q);
  end

  // Conservation properties, the same as the proof
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> ran_q);

  a_socket_sum :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> socket_sum <= (PwrW + 2)'(limit_q));

  a_dom_sum :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> dom_sum <= dom_bound);

  a_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !stray);

  for (genvar p = 0; p < NumPart; p++) begin : g_part
    a_part_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        done |-> part_sum[p] <= (PwrW + 2)'(part_budget[p]));

    a_guarantee :
    assert property (@(posedge clk) disable iff (!rst_n)
        done && claims_fit |-> part_budget[p] >= claim[p]);
  end

  // Stage contracts on the real stages
  logic search_run_q = 1'b0;
  pwr_t [NumPart-1:0] eng_grant_q = '0;
  logic [NumPart-1:0] eng_granted_q = '0;
  pwr_t eng_left_q = '0;
  logic [PwrW+1:0] eng_claim_sum;
  logic [PwrW+1:0] eng_grant_sum;
  logic [NumPart-1:0][PwrW+1:0] core_total;
  logic core_stray;
  logic [PwrW+1:0] dom_out_sum;
  logic [PwrW+1:0] dom_guar_sum;
  logic [NumCore-1:0] dom_core_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.start || u_dut.eng_done) begin
      search_run_q <= 1'b0;
    end else if (u_dut.eng_start_q) begin
      search_run_q <= 1'b1;
    end
    if (!rst_n || u_dut.eng_start_q) begin
      eng_grant_q   <= '0;
      eng_granted_q <= '0;
      eng_left_q    <= u_dut.eng_budget_q;
    end else if (u_dut.eng_grant_valid) begin
      eng_grant_q[u_dut.eng_grant_idx]   <= u_dut.eng_grant;
      eng_granted_q[u_dut.eng_grant_idx] <= 1'b1;
      eng_left_q                         <= eng_left_q - u_dut.eng_grant;
    end
  end

  always_comb begin
    eng_claim_sum = '0;
    eng_grant_sum = (PwrW + 2)'(eng_left_q);
    core_total = '0;
    core_stray = 1'b0;
    dom_out_sum = '0;
    dom_guar_sum = '0;
    for (int unsigned p = 0; p < NumPart; p++) begin
      eng_claim_sum = eng_claim_sum + (PwrW + 2)'(u_dut.eng_claim_q[p]);
      eng_grant_sum = eng_grant_sum + (PwrW + 2)'(eng_grant_q[p]);
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (u_dut.member_q[c]) begin
        core_total[core_map[c]] = core_total[core_map[c]] +
            (PwrW + 2)'(u_dut.core_guar[c]) + (PwrW + 2)'(u_dut.core_surplus[c]);
      end else if (u_dut.core_guar[c] != '0 || u_dut.core_surplus[c] != '0) begin
        core_stray = 1'b1;
      end
      dom_out_sum = dom_out_sum + (PwrW + 2)'(u_dut.dom_budget[c]);
      dom_guar_sum = dom_guar_sum + (PwrW + 2)'(u_dut.core_guar[c]);
      dom_core_ok[c] = 17'(u_dut.dom_budget[c]) <=
          17'(u_dut.core_guar[c]) + 17'(u_dut.core_surplus[c]);
    end
  end

  a_search_grant_running :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.eng_grant_valid |-> search_run_q);

  a_search_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.eng_grant_valid |-> int'(u_dut.eng_grant_idx) < NumPart &&
      !eng_granted_q[u_dut.eng_grant_idx] && u_dut.eng_grant <= eng_left_q);

  a_search_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.eng_done |-> search_run_q && eng_granted_q == '1 && u_dut.eng_remain == eng_left_q &&
      eng_grant_sum == (PwrW + 2)'(u_dut.eng_budget_q));

  a_search_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.eng_done |-> u_dut.eng_fit == (eng_claim_sum <= (PwrW + 2)'(u_dut.eng_budget_q)));

  a_search_fit_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.eng_done && u_dut.eng_fit |-> eng_grant_q == u_dut.eng_claim_q);

  a_core_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.core_done |-> !core_stray);

  for (genvar p = 0; p < NumPart; p++) begin : g_core
    a_core_part_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.core_done |-> core_total[p] <= (PwrW + 2)'(u_dut.budget_q[p]));
  end

  a_core_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(u_dut.state_q) == StDomain |=> $stable(
      u_dut.core_guar
  ) && $stable(
      u_dut.core_surplus
  ));

  a_dom_cap :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.dom_done |-> dom_out_sum <= bound(
      dom_guar_sum, u_dut.dom_cap_q[0], u_dut.dom_sust_q[0]
  ));

  a_dom_core_total :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.dom_done |-> &dom_core_ok);

  // Count property hits and failures
  int unsigned errors = 0;
  int unsigned dones = 0;
  int unsigned fits = 0;
  int unsigned oversubs = 0;
  int unsigned strays = 0;
  int unsigned longest = 0;
  int unsigned run_cycles = 0;

  a_done_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> run_cycles <= BoundCycles);

  always @(posedge clk) begin
    if (rst_n && done) begin
      dones++;
      if (run_cycles > longest) longest = run_cycles;
      if (socket_sum > (PwrW + 2)'(limit_q) || dom_sum > dom_bound || stray) errors++;
      for (int unsigned p = 0; p < NumPart; p++) begin
        if (part_sum[p] > (PwrW + 2)'(part_budget[p])) errors++;
        if (claims_fit && part_budget[p] < claim[p]) errors++;
      end
      if (claims_fit && claim_sum != '0) fits++;
      if (!claims_fit) oversubs++;
      for (int unsigned c = 0; c < NumCore; c++) begin
        if (int'(core_map[c]) >= NumPart && int'(core_map[c]) < int'(glob.parts_in_use)) strays++;
      end
    end
    run_cycles = (tick.period && glob.cap_en) ? 0 : run_cycles + 1;
  end

  // Draw a power value, often small, sometimes near full scale
  function automatic pwr_t draw_pwr(input int unsigned scale);
    case ($urandom_range(
        3
    ))
      0: return pwr_t'($urandom_range(scale));
      1: return pwr_t'($urandom_range(64));
      2: return pwr_t'($urandom) & pwr_t'(24'hff_ffff);
      default: return pwr_t'($urandom_range(scale * 4));
    endcase
  endfunction

  // Load new active copies on the edge after the strobe
  task automatic strobe_and_load();
    tick.period <= 1'b1;
    plat_limit  <= draw_pwr(40000);
    @(posedge clk);
    tick.period <= 1'b0;
    glob.cap_en <= ($urandom_range(9) != 0);
    glob.policy <= policy_e'($urandom_range(3));
    // Put partitions that do not exist in use now and then
    if ($urandom_range(3) == 0) begin
      glob.parts_in_use <= 4'($urandom_range(8, 3));
    end else begin
      glob.parts_in_use <= 4'($urandom_range(2));
    end
    glob.socket_limit <= draw_pwr(40000);
    glob.headroom <= 8'($urandom);
    for (int unsigned p = 0; p < NumPart; p++) begin
      part[p].demand <= draw_pwr(30000);
      part[p].weight <= ($urandom_range(4) == 0) ? 8'd0 : 8'($urandom);
      part[p].guarantee <= draw_pwr(20000);
      part[p].cap <= draw_pwr(30000);
      part[p].rank <= part_idx_t'($urandom_range(2));
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      // Name a partition that does not exist now and then
      if ($urandom_range(3) == 0) begin
        core_map[c] <= part_idx_t'($urandom_range(7, NumPart));
      end else begin
        core_map[c] <= part_idx_t'($urandom_range(NumPart - 1));
      end
      core_leak[c] <= pwr_core_t'($urandom);
    end
    dom_cap[0] <= draw_pwr(30000);
    dom_sust_pwr[0] <= draw_pwr(30000);
  endtask

  initial begin
    int unsigned cycles;
    glob.cap_en = 1'b1;
    glob.parts_in_use = 4'd2;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned n = 0; n < NumAllocs; n++) begin
      strobe_and_load();
      // Deliver the averages at a random point of the allocation
      fork
        begin
          repeat ($urandom_range(700)) @(posedge clk);
          for (int unsigned c = 0; c < NumCore; c++) begin
            core_avg[c] <= ($urandom_range(3) == 0) ? pwr_core_t'($urandom) :
                pwr_core_t'($urandom_range(20000));
          end
          avg_valid <= 1'b1;
          @(posedge clk);
          avg_valid <= 1'b0;
        end
      join
      cycles = 0;
      while ((busy || start_q) && cycles < 4000) begin
        @(posedge clk);
        cycles++;
      end
      repeat ($urandom_range(5)) @(posedge clk);
      if (n % 50 == 49) begin
        $display("[%0t] %0d allocations, %0d published, longest %0d cycles", $time, n + 1, dones,
                 longest);
      end
      // Reset in the middle of an allocation now and then
      if (n % 17 == 16) begin
        strobe_and_load();
        repeat ($urandom_range(300)) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        $display("[%0t] reset during an allocation", $time);
      end
    end

    repeat (5) @(posedge clk);
    $display(
        "%0d publications with fitting guarantees, %0d oversubscribed, %0d cores on missing partitions",
        fits, oversubs, strays);
    if (errors != 0 || dones < NumAllocs / 2 || fits < NumAllocs / 20 || oversubs < NumAllocs / 20 ||
        strays == 0) begin
      $display("conservation errors %0d, publications %0d", errors, dones);
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("%0d publications checked, longest allocation %0d cycles", dones, longest);
    $display("TEST PASSED");
    $finish;
  end

endmodule
