// Window, period and bucket timebase

module kpc_cfg_timebase
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    // Pending copies and their write strobe
    input  logic   write_i,
    input  time_t  pend_window_i,
    input  time_t  pend_period_i,
    input  time_t  pend_bucket_i,
    // Active copies
    output time_t  act_window_o,
    output time_t  act_period_o,
    output time_t  act_bucket_o,
    output recip_t recip_o,
    output logic   pending_o,
    output tick_t  tick_o
);

  localparam int unsigned DividendW = RecipW;
  localparam logic [DividendW-1:0] RecipDividend = DividendW'(1) << (DividendW - 1);

  // Build the reset reciprocal by shift and subtract, as the divider does
  function automatic recip_t recip_of(input int unsigned divisor);
    longint unsigned rem;
    recip_t quot;
    rem  = 0;
    quot = '0;
    for (int b = DividendW - 1; b >= 0; b--) begin
      rem = (rem << 1) | longint'(RecipDividend[b]);
      if (rem >= longint'(divisor)) begin
        rem     = rem - longint'(divisor);
        quot[b] = 1'b1;
      end
    end
    return quot;
  endfunction

  localparam recip_t RecipReset = recip_of(Cfg.PeriodWindows);

  time_t                  act_window_q;
  time_t                  act_period_q;
  time_t                  act_bucket_q;
  recip_t                 recip_q;
  recip_t                 recip_pend_q;
  logic                   stale_q;
  logic                   ready_q;
  logic                   pending_q;

  time_t                  window_cnt_q;
  logic                   window_end_q;
  time_t                  period_cnt_q;
  time_t                  bucket_cnt_q;

  logic                   div_start;
  logic                   div_busy;
  logic                   unused_div_busy;
  logic                   div_done;
  logic   [DividendW-1:0] div_quot;

  logic                   period_end;
  logic                   bucket_end;
  logic                   swap;
  time_t                  next_window;
  time_t                  next_period;
  time_t                  next_bucket;

  // Restart the reciprocal at every timebase write, so that a write during a
  // running division costs no more than a single write
  assign div_start = stale_q;
  assign unused_div_busy = div_busy;

  kpc_div #(
      .DividendW(DividendW),
      .DivisorW (TimeW),
      .Restart  (1'b1)
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .dividend_i(RecipDividend),
      .divisor_i (pend_period_i),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quotient_o(div_quot)
  );

  // A result is kept only if no write came after its start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q      <= 1'b0;
      ready_q      <= 1'b1;
      recip_pend_q <= RecipReset;
    end else begin
      if (div_start) begin
        stale_q <= 1'b0;
      end
      if (div_done && !stale_q && !write_i) begin
        ready_q      <= 1'b1;
        recip_pend_q <= recip_t'(div_quot);
      end
      if (write_i) begin
        stale_q <= 1'b1;
        ready_q <= 1'b0;
      end
    end
  end

  // Load the group only at a boundary with a matching reciprocal
  assign period_end  = window_end_q && (period_cnt_q == '0);
  assign bucket_end  = window_end_q && (bucket_cnt_q == '0);
  assign swap        = period_end && ready_q;

  assign next_window = swap ? pend_window_i : act_window_q;
  assign next_period = swap ? pend_period_i : act_period_q;
  assign next_bucket = swap ? pend_bucket_i : act_bucket_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_window_q <= TimeW'(Cfg.WindowCycles);
      act_period_q <= TimeW'(Cfg.PeriodWindows);
      act_bucket_q <= TimeW'(Cfg.BucketWindows);
      recip_q      <= RecipReset;
      pending_q    <= 1'b0;
    end else begin
      if (swap) begin
        act_window_q <= pend_window_i;
        act_period_q <= pend_period_i;
        act_bucket_q <= pend_bucket_i;
        recip_q      <= recip_pend_q;
        pending_q    <= 1'b0;
      end
      if (write_i) begin
        pending_q <= 1'b1;
      end
    end
  end

  // Count cycles within the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cnt_q <= TimeW'(Cfg.WindowCycles - 1);
      window_end_q <= 1'b0;
    end else begin
      if (window_end_q) begin
        window_cnt_q <= next_window - 1'b1;
      end else begin
        window_cnt_q <= window_cnt_q - 1'b1;
      end
      window_end_q <= !window_end_q && (window_cnt_q == TimeW'(1));
    end
  end

  // Count windows within the period and the bucket
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_cnt_q <= TimeW'(Cfg.PeriodWindows - 1);
      bucket_cnt_q <= TimeW'(Cfg.BucketWindows - 1);
    end else if (window_end_q) begin
      if (period_end) begin
        period_cnt_q <= next_period - 1'b1;
      end else begin
        period_cnt_q <= period_cnt_q - 1'b1;
      end
      if (bucket_end) begin
        bucket_cnt_q <= next_bucket - 1'b1;
      end else if (swap && (bucket_cnt_q > pend_bucket_i)) begin
        bucket_cnt_q <= pend_bucket_i - 1'b1;
      end else begin
        bucket_cnt_q <= bucket_cnt_q - 1'b1;
      end
    end
  end

  assign act_window_o = act_window_q;
  assign act_period_o = act_period_q;
  assign act_bucket_o = act_bucket_q;
  assign recip_o      = recip_q;
  assign pending_o    = pending_q;
  assign tick_o       = '{window: window_end_q, period: period_end, bucket: bucket_end};

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.WindowCycles >= MinWindowCycles && Cfg.WindowCycles < 2 ** TimeW)
    else $error("kpc_cfg_timebase: window of %0d cycles", Cfg.WindowCycles);
    assert (Cfg.PeriodWindows >= 1 && Cfg.PeriodWindows < 2 ** TimeW)
    else $error("kpc_cfg_timebase: period of %0d windows", Cfg.PeriodWindows);
    assert (Cfg.BucketWindows >= 1 && Cfg.BucketWindows < 2 ** TimeW)
    else $error("kpc_cfg_timebase: bucket of %0d windows", Cfg.BucketWindows);
  end

  a_window_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_window_q >= MinWindowCycles);
  a_period_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_period_q != '0 && act_bucket_q != '0);
  a_window_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_end_q |=> !window_end_q);
  a_strobes_on_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tick_o.period || tick_o.bucket) |->
      tick_o.window);
  a_recip_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_q == recip_of(32'(act_period_q)));
`endif

endmodule
