// Secondary side of the die-to-die exchange

module kpc_d2d_sec
  import kpc_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     active_i,
    input  logic     link_i,
    input  logic     link_rise_i,
    input  logic     period_i,
    input  logic     cap_en_i,
    input  pwr_t     uncapped_draw_i,
    // Allocator
    input  logic     alloc_busy_i,
    input  logic     cut_ok_i,
    input  logic     alloc_done_i,
    input  logic     cut_done_i,
    input  pwr_t     claim_guar_i,
    input  pwr_t     claim_total_i,
    output pwr_t     die_limit_o,
    output logic     cut_o,
    // Sideband
    input  logic     grant_i,
    input  pwr_t     grant_value_i,
    input  d2d_tag_t grant_tag_i,
    input  logic     report_sent_i,
    output logic     report_valid_o,
    output d2d_msg_t report_msg_o,
    // Status
    output d2d_tag_t grant_tag_o,
    output pwr_t     grant_o,
    output pwr_t     holding_o
);

  function automatic pwr_t max_of(pwr_t a, pwr_t b);
    return (a > b) ? a : b;
  endfunction

  logic     active_q;
  logic     activate;
  logic     cap_q;
  logic     cap_change;

  // Latest grant received
  pwr_t     latest_q;
  d2d_tag_t tag_q;

  // Grants read by the running and the published allocation
  logic     run_valid_q;
  pwr_t     run_q;
  pwr_t     pub_q;
  logic     run_capped_q;
  logic     bounded_q;
  logic     run_valid_d;
  pwr_t     run_d;
  pwr_t     pub_d;
  logic     run_capped_d;
  logic     bounded_d;

  // Claims of the latest publish
  pwr_t     guar_q;
  pwr_t     demand_q;

  logic     report_q;
  logic     report_event;

  logic     cut_req_q;
  logic     cut_req_d;

  logic     boundary;
  logic     start;
  logic     publish;
  pwr_t     newest;
  pwr_t     holding;
  pwr_t     reported;

  assign activate   = active_i && !active_q;
  assign cap_change = active_i && (cap_en_i != cap_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      cap_q    <= 1'b0;
    end else begin
      active_q <= active_i;
      cap_q    <= cap_en_i;
    end
  end

  // Take every grant, a repeated one included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
      tag_q    <= '0;
    end else if (grant_i) begin
      latest_q <= grant_value_i;
      tag_q    <= grant_tag_i;
    end
  end

  // Allocator runs: a boundary with capping on, or a cut that the allocator takes
  assign boundary = period_i && cap_en_i;
  assign start    = active_i && (boundary || cut_o);
  assign publish  = active_i && (alloc_done_i || cut_done_i);

  // Follow the grant each allocation read, publish first when a run ends as the next starts
  always_comb begin
    run_valid_d  = run_valid_q;
    run_d        = run_q;
    pub_d        = pub_q;
    run_capped_d = run_capped_q;
    if (!active_i) begin
      run_valid_d  = 1'b0;
      run_capped_d = 1'b0;
    end else begin
      if (publish && run_valid_q) begin
        run_valid_d = 1'b0;
        pub_d       = run_q;
      end
      if (cap_change) begin
        run_capped_d = 1'b0;
      end
      if (start) begin
        run_valid_d  = 1'b1;
        run_d        = latest_q;
        run_capped_d = 1'b1;
      end
    end
  end

  // Bounded once a run started with capping on publishes, until capping changes
  always_comb begin
    bounded_d = bounded_q;
    if (!active_i || !cap_en_i || cap_change) begin
      bounded_d = 1'b0;
    end else if (publish && run_valid_q && run_capped_q) begin
      bounded_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q  <= 1'b0;
      run_q        <= '0;
      pub_q        <= '0;
      run_capped_q <= 1'b0;
      bounded_q    <= 1'b0;
    end else begin
      run_valid_q  <= run_valid_d;
      run_q        <= run_d;
      pub_q        <= pub_d;
      run_capped_q <= run_capped_d;
      bounded_q    <= bounded_d;
    end
  end

  // Keep the claims of every publish for the reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guar_q   <= '0;
      demand_q <= '0;
    end else if (alloc_done_i || cut_done_i) begin
      guar_q   <= claim_guar_i;
      demand_q <= claim_total_i;
    end
  end

  // Holding, and the uncapped-draw bound while the budgets do not bound the die
  assign holding = max_of(max_of(pub_q, run_valid_q ? run_q : '0), latest_q);
  assign reported = bounded_q ? holding : max_of(holding, uncapped_draw_i);

  // Queue a report on each event, and drop it while the link is down
  assign report_event = activate || link_rise_i || publish || grant_i || cap_change ||
      (active_i && period_i && !cap_en_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= 1'b0;
    end else begin
      report_q <= active_i && link_i && (report_event || (report_q && !report_sent_i));
    end
  end

  // Compare a grant with what the newest run read, which a run starting now reads as latest_q
  assign newest = start ? latest_q : (run_valid_q ? run_q : pub_q);

  always_comb begin
    cut_req_d = cut_req_q;
    if (!active_i || !cap_en_i || cap_change) begin
      cut_req_d = 1'b0;
    end else if (grant_i) begin
      cut_req_d = grant_value_i < newest;
    end else if (start) begin
      cut_req_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_req_q <= 1'b0;
    end else begin
      cut_req_q <= cut_req_d;
    end
  end

  // Start a cut only where the allocator takes it
  assign cut_o = cut_req_q && active_i && cut_ok_i;

  assign die_limit_o = latest_q;
  assign report_valid_o = report_q;
  assign report_msg_o = '{
          kind: MsgReport,
          tag: tag_q,
          value: reported,
          guar: guar_q,
          demand: demand_q
      };
  assign grant_tag_o = tag_q;
  assign grant_o = latest_q;
  assign holding_o = reported;

  // Assertions
`ifndef SYNTHESIS
  a_report_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_q |-> active_q);

  a_cut_allocator_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_o |-> cap_en_i && !alloc_busy_i && !period_i);

  // A cut lowers the limit of the newest run
  a_cut_lowers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_o |-> latest_q < (run_valid_q ? run_q : pub_q));

  a_cut_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_o |-> cut_req_q);

  a_no_request_uncapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cap_q |-> !cut_req_q);

  a_holding_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      holding >= latest_q && holding >= pub_q && (!run_valid_q || holding >= run_q));

  a_unbounded_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !bounded_q |-> reported >= uncapped_draw_i);

  a_bounded_capping :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bounded_q |-> active_q && cap_q);

  a_run_on_allocator :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_valid_q && active_i && !publish |-> alloc_busy_i);
`endif

endmodule
