// Exchange split properties in simulation

module tb_kpc_d2d_split_sva;
  import kpc_pkg::*;

  localparam int unsigned NumSplits = 20000;
  localparam int unsigned WideW = 2 * PwrW + 2;
  localparam int unsigned CountW = 8;
  localparam int unsigned Latency = PwrW + 16;

  typedef logic [WideW-1:0] wide_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        start = 1'b0;
  logic        abort = 1'b0;
  pwr_t        socket_in = '0;
  pwr_t        guar_own_in = '0;
  pwr_t        demand_own_in = '0;
  pwr_t        guar_peer_in = '0;
  pwr_t        demand_peer_in = '0;
  die_weight_t weight_own_in = '0;
  die_weight_t weight_peer_in = '0;
  pwr_t        step_in = '0;
  logic        busy;
  logic        done;
  pwr_t        share;
  pwr_t        band_lo;
  pwr_t        band_hi;
  logic        oversub;

  always #5 clk = ~clk;

  kpc_d2d_split u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .abort_i      (abort),
      .socket_i     (socket_in),
      .guar_own_i   (guar_own_in),
      .demand_own_i (demand_own_in),
      .guar_peer_i  (guar_peer_in),
      .demand_peer_i(demand_peer_in),
      .weight_own_i (weight_own_in),
      .weight_peer_i(weight_peer_in),
      .step_i       (step_in),
      .busy_o       (busy),
      .done_o       (done),
      .share_o      (share),
      .band_lo_o    (band_lo),
      .band_hi_o    (band_hi),
      .oversub_o    (oversub)
  );

  // Record the operands as they stand in the cycle after the latest start
  logic                     start_q = 1'b0;
  logic                     run_q = 1'b0;
  logic        [CountW-1:0] count_q = '0;
  pwr_t                     socket_q = '0;
  pwr_t                     guar_own_q = '0;
  pwr_t                     demand_own_q = '0;
  pwr_t                     guar_peer_q = '0;
  pwr_t                     demand_peer_q = '0;
  die_weight_t              weight_own_q = '0;
  die_weight_t              weight_peer_q = '0;
  pwr_t                     step_q = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      start_q <= 1'b0;
      run_q   <= 1'b0;
      count_q <= '0;
    end else begin
      start_q <= start;
      if (start) begin
        run_q   <= 1'b1;
        count_q <= CountW'(1);
      end else if (done) begin
        run_q <= 1'b0;
      end else if (run_q && count_q != '1) begin
        count_q <= count_q + 1'b1;
      end
    end
    if (start_q) begin
      socket_q      <= socket_in;
      guar_own_q    <= guar_own_in;
      demand_own_q  <= demand_own_in;
      guar_peer_q   <= guar_peer_in;
      demand_peer_q <= demand_peer_in;
      weight_own_q  <= weight_own_in;
      weight_peer_q <= weight_peer_in;
      step_q        <= step_in;
    end
  end

  // Form the claims, the shares and the weights of the recorded split
  wide_t socket;
  wide_t guar_own;
  wide_t guar_peer;
  wide_t guar_sum;
  wide_t top_own;
  wide_t top_peer;
  wide_t unmet_own;
  wide_t unmet_peer;
  wide_t share_peer;
  wide_t share_own;
  wide_t weight_own;
  wide_t weight_peer;
  wide_t weight_sum;
  wide_t left;
  wide_t rest;
  wide_t claim_own;
  wide_t claim_peer;
  wide_t step_lower;
  wide_t step_upper;
  wide_t band_lower;
  wide_t band_upper;
  logic  fit;
  logic  both_met;
  logic  checked;

  always_comb begin
    socket      = wide_t'(socket_q);
    guar_own    = wide_t'(guar_own_q);
    guar_peer   = wide_t'(guar_peer_q);
    guar_sum    = guar_own + guar_peer;
    top_own     = wide_t'((demand_own_q > guar_own_q) ? demand_own_q : guar_own_q);
    top_peer    = wide_t'((demand_peer_q > guar_peer_q) ? demand_peer_q : guar_peer_q);
    unmet_own   = top_own - guar_own;
    unmet_peer  = top_peer - guar_peer;
    share_peer  = wide_t'(share);
    share_own   = socket - share_peer;
    fit         = guar_sum <= socket;
    both_met    = top_own + top_peer <= socket;
    left        = socket - guar_sum;
    rest        = socket - top_own - top_peer;

    // Split evenly when both weights are 0
    weight_own  = wide_t'(weight_own_q);
    weight_peer = wide_t'(weight_peer_q);
    if (weight_own == '0 && weight_peer == '0) begin
      weight_own  = wide_t'(1);
      weight_peer = wide_t'(1);
    end
    weight_sum = weight_own + weight_peer;

    // Band in which no grant is needed
    claim_peer = fit ? guar_peer : share_peer;
    claim_own  = fit ? guar_own : share_own;
    step_lower = (share_peer > wide_t'(step_q)) ? share_peer - wide_t'(step_q) : '0;
    step_upper = share_peer + wide_t'(step_q);
    band_lower = (step_lower > claim_peer) ? step_lower : claim_peer;
    band_upper = (step_upper < socket - claim_own) ? step_upper : socket - claim_own;
  end

  assign checked = done && run_q;

  // Properties of the proof
  a_split_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (run_q && !done));

  a_split_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) run_q |-> count_q <= CountW'(Latency));

  a_split_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> run_q);

  a_split_within_socket :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> share_peer <= socket);

  a_split_oversub :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> oversub == !fit);

  a_split_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> wide_t'(band_lo) == band_lower && wide_t'(band_hi) == band_upper);

  a_split_guarantee :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && fit |-> share_peer >= guar_peer && share_own >= guar_own);

  a_split_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && !fit |-> share_peer <= guar_peer && share_own <= guar_own);

  a_split_cut_fraction :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && !fit |-> share_peer * guar_sum < socket * guar_peer + guar_sum &&
      socket * guar_peer < share_peer * guar_sum + guar_sum);

  a_split_max_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && fit && !both_met |-> share_peer <= top_peer && share_own <= top_own);

  a_split_unmet_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && fit && !both_met && share_peer < top_peer && share_own < top_own |->
      (share_peer - guar_peer) * weight_sum < left * weight_peer + weight_sum &&
      left * weight_peer < (share_peer - guar_peer) * weight_sum + weight_sum);

  a_split_peer_met :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && fit && !both_met && share_peer == top_peer |->
      unmet_peer * weight_sum < left * weight_peer + weight_sum);

  a_split_own_met :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && fit && !both_met && share_own == top_own |->
      unmet_own * weight_sum < left * weight_own + weight_sum);

  a_split_demand_met :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && both_met |-> share_peer >= top_peer && share_own >= top_own);

  a_split_rest_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && both_met |->
      (share_peer - top_peer) * weight_sum < rest * weight_peer + weight_sum &&
      rest * weight_peer < (share_peer - top_peer) * weight_sum + weight_sum);

  // Count the cases reached
  int unsigned dones = 0;
  int unsigned cuts = 0;
  int unsigned both_unmet = 0;
  int unsigned peer_met = 0;
  int unsigned own_met = 0;
  int unsigned all_met = 0;
  int unsigned restarts = 0;
  int unsigned aborts = 0;

  always @(posedge clk) begin
    if (rst_n && checked) begin
      dones++;
      if (!fit) cuts++;
      else if (both_met) all_met++;
      else if (share_peer == top_peer) peer_met++;
      else if (share_own == top_own) own_met++;
      else both_unmet++;
    end
    if (rst_n && busy && start) restarts++;
    if (rst_n && busy && abort) aborts++;
  end

  // Draw a power value, often small, sometimes near full scale
  function automatic pwr_t draw_pwr(input pwr_t scale);
    case ($urandom_range(
        4
    ))
      0: return pwr_t'($urandom_range(16));
      1: return pwr_t'($urandom) & pwr_t'('1);
      2: return '0;
      default: return pwr_t'($urandom_range(int'(scale)));
    endcase
  endfunction

  function automatic die_weight_t draw_weight();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return die_weight_t'(1);
      2: return '1;
      default: return die_weight_t'($urandom);
    endcase
  endfunction

  // Put new operands on the inputs, with the claims scaled to S
  task automatic draw_operands();
    pwr_t socket;
    pwr_t scale;
    pwr_t guar_own;
    pwr_t guar_peer;
    socket = draw_pwr(pwr_t'(24'h40_0000));
    scale = (socket == '0 || $urandom_range(3) == 0) ? pwr_t'($urandom_range(64)) : socket;
    guar_own = draw_pwr(scale >> $urandom_range(2));
    guar_peer = draw_pwr(scale >> $urandom_range(2));
    socket_in = socket;
    guar_own_in = guar_own;
    guar_peer_in = guar_peer;
    demand_own_in = ($urandom_range(4) == 0) ? guar_own : draw_pwr(scale);
    demand_peer_in = ($urandom_range(4) == 0) ? guar_peer : draw_pwr(scale);
    weight_own_in = draw_weight();
    weight_peer_in = draw_weight();
    step_in = ($urandom_range(2) == 0) ? '0 : draw_pwr(scale >> 3);
  endtask

  initial begin
    int unsigned cycles;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int unsigned n = 0; n < NumSplits; n++) begin
      draw_operands();
      start = 1'b1;
      @(negedge clk);
      start  = 1'b0;
      cycles = 0;
      while ((busy || start_q) && cycles < 4 * Latency) begin
        // Change the inputs after the capture now and then
        if (cycles > 1 && $urandom_range(15) == 0) draw_operands();
        // Start again or abort in the middle now and then
        if ($urandom_range(399) == 0) begin
          draw_operands();
          start = 1'b1;
        end else if ($urandom_range(199) == 0) begin
          abort = 1'b1;
        end
        @(negedge clk);
        start = 1'b0;
        abort = 1'b0;
        cycles++;
      end
      repeat ($urandom_range(2)) @(negedge clk);

      // Reset in the middle of a split now and then
      if (n % 97 == 96) begin
        draw_operands();
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        repeat ($urandom_range(Latency)) @(negedge clk);
        // Start the next split in the first cycle after the reset
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (n % 5000 == 4999) begin
        $display("[%0t] %0d splits, %0d checked", $time, n + 1, dones);
      end
    end

    repeat (5) @(negedge clk);
    $display("%0d checked: %0d cut, %0d both unmet, %0d peer met, %0d own met, %0d both met",
             dones, cuts, both_unmet, peer_met, own_met, all_met);
    $display("%0d restarts, %0d aborts", restarts, aborts);
    if (dones < NumSplits / 2 || cuts < NumSplits / 50 || both_unmet < NumSplits / 50 ||
        peer_met < NumSplits / 50 || own_met < NumSplits / 50 || all_met < NumSplits / 50 ||
        restarts == 0 || aborts == 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
