// Sustained rail-current limit and domain budget caps

module kpc_cur_lim_sust
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              bucket_i,
    input  logic                              cur_valid_i,
    input  cur_t         [Cfg.NumDomains-1:0] cur_i,
    input  sust_window_t                      sust_window_i,
    input  time_t                             bucket_windows_i,
    input  cur_t         [Cfg.NumDomains-1:0] sust_limit_i,
    input  pwr_t         [Cfg.NumDomains-1:0] cap_min_i,
    input  pwr_t         [Cfg.NumDomains-1:0] cap_max_i,
    input  vcode_t       [Cfg.NumDomains-1:0] vcode_i,
    output pwr_t         [Cfg.NumDomains-1:0] dom_cap_o,
    output pwr_t         [Cfg.NumDomains-1:0] dom_sust_pwr_o,
    output logic         [Cfg.NumDomains-1:0] sust_active_o
);

  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned Depth = Cfg.RingDepth;
  localparam int unsigned AddrW = unsigned'($clog2(Depth));
  localparam int unsigned RingCountW = AddrW + 1;
  localparam int unsigned BucketW = 32;
  localparam int unsigned RunW = BucketW + AddrW;
  localparam int unsigned LnW = 2 * CurW;
  localparam int unsigned WlnW = LnW + RingCountW;
  localparam int unsigned QvW = CurW + VcodeW;
  localparam int unsigned ScaleW = 13;
  localparam int unsigned ScaleShift = 16;
  localparam int unsigned RawW = QvW + ScaleW;
  // 0.08 W per A and code, scaled by 2^16 and rounded down so the power errs low
  localparam logic [ScaleW-1:0] PwrPerCurCode = ScaleW'(5242);

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [RunW-1:0] run_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [RingCountW-1:0] ring_count_t;
  typedef logic [WlnW-1:0] wln_t;
  typedef logic [QvW-1:0] qv_t;
  typedef logic [RawW-1:0] raw_t;

  typedef enum logic [1:0] {
    RingIdle,
    RingRead,
    RingUpdate
  } ring_state_e;

  typedef enum logic [2:0] {
    CapIdle,
    CapProduct,
    CapWindow,
    CapHeadroom,
    CapStart,
    CapWait
  } cap_state_e;

  // Bucket accumulators
  bucket_t     [        ND-1:0] acc_q;
  logic                         bucket_pend_q;
  logic                         win_done_q;

  // Ring state
  ring_state_e                  ring_state_q;
  addr_t                        wp_q;
  ring_count_t                  count_q;
  ring_count_t                  window_q;
  run_t        [        ND-1:0] run_q;
  logic                         need_read_q;
  addr_t                        read_addr_q;
  dom_idx_t                     upd_dom_q;
  logic                         upd1_valid_q;
  dom_idx_t                     upd1_dom_q;
  run_t                         upd1_diff_q;
  logic                         ring_done_q;

  // Cap engine state
  cap_state_e                   cap_state_q;
  dom_idx_t                     cap_dom_q;
  logic                         again_q;
  ring_count_t                  eff_window_q;
  run_t                         run_snap_q;
  logic                         ring_busy;
  logic        [       LnW-1:0] ln_q;
  wln_t                         wln_q;
  bucket_t                      head_q;
  cur_t                         limit_q;
  time_t                        divisor_q;
  cur_t        [        ND-1:0] allow_q;
  logic        [        ND-1:0] allow_valid_q;
  logic        [        ND-1:0] allow_active_q;

  // Conversion pipeline state
  dom_idx_t                     conv_dom_q;
  dom_idx_t                     conv_write_dom_q;
  qv_t                          conv_limit_qv_q;
  qv_t                          conv_allow_qv_q;
  pwr_t                         conv_min_q;
  pwr_t                         conv_max_q;
  logic                         conv_min_over_max_q;
  logic                         conv_valid_q;
  logic                         conv_active_q;
  pwr_t        [        ND-1:0] cap_q;
  pwr_t        [        ND-1:0] sust_pwr_q;
  logic        [        ND-1:0] cap_valid_q;
  logic        [        ND-1:0] sust_q;

  logic                         close;
  logic                         restart;
  ring_count_t                  new_window;
  ring_count_t                  kept_count;
  logic        [ND*BucketW-1:0] ram_wdata;
  logic        [ND*BucketW-1:0] ram_rdata;
  logic                         ram_req;
  logic                         ram_we;
  logic                         ring_active;
  addr_t                        ram_addr;
  bucket_t     [        ND-1:0] acc_sum;
  logic        [        ND-1:0] acc_carry;
  bucket_t                      old_bucket;
  run_t                         run_next;
  ring_count_t                  next_eff;
  wln_t                         run_wide;
  wln_t                         head_full;
  logic                         div_start;
  logic                         div_busy;
  logic                         div_done;
  bucket_t                      div_quot;
  cur_t                         allowed;
  raw_t                         limit_raw;
  raw_t                         allow_raw;
  pwr_t                         limit_pwr;
  pwr_t                         allow_pwr;
  pwr_t                         cap_next;

  // Accumulate each window's currents into the bucket, saturating
  for (genvar d = 0; d < ND; d++) begin : g_acc
    assign {acc_carry[d], acc_sum[d]} = {1'b0, acc_q[d]} + (BucketW + 1)'(cur_i[d]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q         <= '0;
      bucket_pend_q <= 1'b0;
      win_done_q    <= 1'b0;
    end else begin
      win_done_q <= cur_valid_i;
      if (bucket_i) begin
        bucket_pend_q <= 1'b1;
      end else if (close) begin
        bucket_pend_q <= 1'b0;
      end
      if (ring_done_q) begin
        acc_q <= '0;
      end else if (cur_valid_i) begin
        for (int unsigned d = 0; d < ND; d++) begin
          acc_q[d] <= acc_carry[d] ? '1 : acc_sum[d];
        end
      end
    end
  end

  // Close a bucket in the cycle after its last window was added
  assign close = (ring_state_q == RingIdle) && win_done_q && bucket_pend_q;
  always_comb begin
    new_window = ring_count_t'(sust_window_i);
    if (new_window == '0) begin
      new_window = ring_count_t'(1);
    end else if (new_window > ring_count_t'(Depth)) begin
      new_window = ring_count_t'(Depth);
    end
  end
  assign restart    = (new_window != window_q);
  assign kept_count = restart ? '0 : count_q;

  // Drop the oldest bucket of the window, add the newest
  for (genvar d = 0; d < ND; d++) begin : g_pack
    assign ram_wdata[d*BucketW+:BucketW] = acc_q[d];
  end

  // Read data is valid only in the cycle after a read, so the leaving word
  // is read again in every update cycle rather than copied to flops
  assign old_bucket = need_read_q ? ram_rdata[unsigned'(int'(upd_dom_q))*BucketW+:BucketW] : '0;
  assign run_next   = (window_q > ring_count_t'(1)) ? upd1_diff_q + run_t'(acc_q[upd1_dom_q]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_state_q <= RingIdle;
      wp_q         <= '0;
      count_q      <= '0;
      window_q     <= '0;
      run_q        <= '0;
      need_read_q  <= 1'b0;
      read_addr_q  <= '0;
      upd_dom_q    <= '0;
      upd1_valid_q <= 1'b0;
      upd1_dom_q   <= '0;
      upd1_diff_q  <= '0;
      ring_done_q  <= 1'b0;
    end else begin
      ring_done_q  <= 1'b0;
      upd1_valid_q <= 1'b0;
      case (ring_state_q)
        RingIdle: begin
          if (close) begin
            ring_state_q <= RingRead;
            window_q     <= new_window;
            count_q      <= kept_count;
            need_read_q  <= (new_window > ring_count_t'(1)) && (kept_count >= new_window - 1'b1);
            read_addr_q  <= wp_q - addr_t'(new_window - 1'b1);
            wp_q         <= wp_q + 1'b1;
            if (restart) begin
              run_q <= '0;
            end
          end
        end
        RingRead: begin
          ring_state_q <= RingUpdate;
          upd_dom_q    <= '0;
        end
        RingUpdate: begin
          upd1_valid_q <= 1'b1;
          upd1_dom_q   <= upd_dom_q;
          upd1_diff_q  <= run_q[upd_dom_q] - run_t'(old_bucket);
          if (upd_dom_q == dom_idx_t'(ND - 1)) begin
            ring_state_q <= RingIdle;
          end else begin
            upd_dom_q <= upd_dom_q + 1'b1;
          end
        end
        default: ring_state_q <= RingIdle;
      endcase
      if (upd1_valid_q) begin
        run_q[upd1_dom_q] <= run_next;
        if (upd1_dom_q == dom_idx_t'(ND - 1)) begin
          ring_done_q <= 1'b1;
          count_q     <= (count_q == ring_count_t'(Depth)) ? count_q : count_q + 1'b1;
        end
      end
    end
  end

  // Write the new bucket, then read the one leaving the window
  assign ring_active = ring_state_q == RingRead || ring_state_q == RingUpdate;
  assign ram_req  = close || (ring_active && need_read_q);
  assign ram_we   = close;
  assign ram_addr = close ? wp_q : read_addr_q;

  kpc_ram_sp #(
      .Depth(Depth),
      .Width(ND * BucketW)
  ) u_ring (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Buckets in the averaging window, including the next one. A close moves
  // the window, the count and the running sums over several cycles, so no
  // allowance starts until the ring update has ended.
  assign ring_busy = close || (ring_state_q != RingIdle) || upd1_valid_q;
  assign next_eff  = (count_q < window_q) ? count_q + 1'b1 : window_q;
  assign run_wide  = wln_t'(run_snap_q);
  assign head_full = (wln_q > run_wide) ? wln_q - run_wide : '0;

  // Allowance of one domain at a time through the divider
  assign div_start = (cap_state_q == CapStart);

  kpc_div #(
      .DividendW(BucketW),
      .DivisorW (TimeW)
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .dividend_i(head_q),
      .divisor_i (divisor_q),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quotient_o(div_quot)
  );

  // Allow no more than the limit, so no bucket borrows from later ones
  assign allowed = (div_quot > bucket_t'(limit_q)) ? limit_q : cur_t'(div_quot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_state_q    <= CapIdle;
      cap_dom_q      <= '0;
      again_q        <= 1'b0;
      eff_window_q   <= '0;
      run_snap_q     <= '0;
      ln_q           <= '0;
      wln_q          <= '0;
      head_q         <= '0;
      limit_q        <= '0;
      divisor_q      <= '0;
      allow_q        <= '0;
      allow_valid_q  <= '0;
      allow_active_q <= '0;
    end else begin
      if (ring_done_q && cap_state_q != CapIdle) begin
        again_q <= 1'b1;
      end
      case (cap_state_q)
        CapIdle: begin
          if (ring_done_q) begin
            cap_state_q <= CapProduct;
            cap_dom_q   <= '0;
          end
        end
        // Take the running sum and the window of the same close
        CapProduct: begin
          if (!ring_busy) begin
            ln_q         <= LnW'(sust_limit_i[cap_dom_q]) * LnW'(bucket_windows_i);
            limit_q      <= sust_limit_i[cap_dom_q];
            divisor_q    <= bucket_windows_i;
            eff_window_q <= next_eff;
            run_snap_q   <= run_q[cap_dom_q];
            cap_state_q  <= CapWindow;
          end
        end
        CapWindow: begin
          wln_q       <= wln_t'(ln_q) * wln_t'(eff_window_q);
          cap_state_q <= CapHeadroom;
        end
        CapHeadroom: begin
          head_q      <= (head_full > wln_t'({BucketW{1'b1}})) ? '1 : bucket_t'(head_full);
          cap_state_q <= CapStart;
        end
        CapStart: begin
          cap_state_q <= CapWait;
        end
        // Store the allowance as a current, the pipeline below converts it
        CapWait: begin
          if (div_done) begin
            allow_q[cap_dom_q]        <= allowed;
            allow_valid_q[cap_dom_q]  <= 1'b1;
            allow_active_q[cap_dom_q] <= (allowed < limit_q);
            if (cap_dom_q != dom_idx_t'(ND - 1)) begin
              cap_dom_q   <= cap_dom_q + 1'b1;
              cap_state_q <= CapProduct;
            end else if (again_q || ring_done_q) begin
              again_q     <= 1'b0;
              cap_dom_q   <= '0;
              cap_state_q <= CapProduct;
            end else begin
              cap_state_q <= CapIdle;
            end
          end
        end
        default: cap_state_q <= CapIdle;
      endcase
    end
  end

  // Convert one domain per cycle, in index order. The powers do not wait for
  // a bucket, so the first allocation and every new voltage see them.
  assign limit_raw = raw_t'(conv_limit_qv_q) * raw_t'(PwrPerCurCode);
  assign allow_raw = raw_t'(conv_allow_qv_q) * raw_t'(PwrPerCurCode);
  assign limit_pwr = pwr_t'(limit_raw >> ScaleShift);
  assign allow_pwr = pwr_t'(allow_raw >> ScaleShift);

  // Raise to the minimum, lower to the maximum, then to the limit power. The
  // compares all run side by side after the scaling, so the clamp adds one
  // compare and a mux to that stage and no chain of three.
  always_comb begin
    if (conv_min_over_max_q || allow_pwr > conv_max_q) begin
      cap_next = (conv_max_q > limit_pwr) ? limit_pwr : conv_max_q;
    end else if (allow_pwr < conv_min_q) begin
      cap_next = (conv_min_q > limit_pwr) ? limit_pwr : conv_min_q;
    end else begin
      cap_next = (allow_pwr > limit_pwr) ? limit_pwr : allow_pwr;
    end
  end

  // Read one domain at its present voltage code
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_dom_q          <= '0;
      conv_write_dom_q    <= '0;
      conv_limit_qv_q     <= '0;
      conv_allow_qv_q     <= '0;
      conv_min_q          <= '0;
      conv_max_q          <= '0;
      conv_min_over_max_q <= 1'b0;
      conv_valid_q        <= 1'b0;
      conv_active_q       <= 1'b0;
    end else begin
      conv_dom_q          <= (conv_dom_q == dom_idx_t'(ND - 1)) ? '0 : conv_dom_q + 1'b1;
      conv_write_dom_q    <= conv_dom_q;
      conv_limit_qv_q     <= qv_t'(sust_limit_i[conv_dom_q]) * qv_t'(vcode_i[conv_dom_q]);
      conv_allow_qv_q     <= qv_t'(allow_q[conv_dom_q]) * qv_t'(vcode_i[conv_dom_q]);
      conv_min_q          <= cap_min_i[conv_dom_q];
      conv_max_q          <= cap_max_i[conv_dom_q];
      conv_min_over_max_q <= (cap_min_i[conv_dom_q] > cap_max_i[conv_dom_q]);
      conv_valid_q        <= allow_valid_q[conv_dom_q];
      conv_active_q       <= allow_active_q[conv_dom_q];
    end
  end

  // Publish its scaled and clamped powers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q       <= '0;
      sust_pwr_q  <= '0;
      cap_valid_q <= '0;
      sust_q      <= '0;
    end else begin
      sust_pwr_q[conv_write_dom_q]  <= limit_pwr;
      cap_q[conv_write_dom_q]       <= cap_next;
      cap_valid_q[conv_write_dom_q] <= conv_valid_q;
      sust_q[conv_write_dom_q]      <= conv_valid_q && conv_active_q;
    end
  end

  for (genvar d = 0; d < ND; d++) begin : g_out
    assign dom_cap_o[d] = cap_valid_q[d] ? cap_q[d] : cap_max_i[d];
  end
  assign sust_active_o  = sust_q;
  assign dom_sust_pwr_o = sust_pwr_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth == (1 << AddrW))
    else $error("kpc_cur_lim_sust: ring depth must be a power of two");
    assert (Depth <= 64)
    else $error("kpc_cur_lim_sust: window register holds at most 64 buckets");
  end

  a_no_current_while_closing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_valid_i |-> ring_state_q == RingIdle && !ring_done_q && !upd1_valid_q);

  a_oldest_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_state_q == RingUpdate |-> run_q[upd_dom_q] >= run_t'(old_bucket));

  a_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= ring_count_t'(Depth));

  a_div_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy);

  a_allowance_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_state_q == CapWait && div_done |-> allowed <= limit_q);

  a_cap_within_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_next <= conv_max_q && cap_next <= limit_pwr
      && (cap_next >= conv_min_q || conv_min_q > conv_max_q || conv_min_q > limit_pwr));

  a_no_cap_before_allowance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((cap_valid_q | sust_q) & ~allow_valid_q) == '0);

  // Reference conversion and clamp, in the order of the specification
  function automatic logic [63:0] ref_power(logic [63:0] current, logic [63:0] code);
    return (current * code * 64'd5242) >> 16;
  endfunction

  function automatic logic [63:0] ref_cap(logic [63:0] allowance, logic [63:0] limit,
                                          logic [63:0] code, logic [63:0] lowest,
                                          logic [63:0] highest);
    logic [63:0] cap;
    cap = ref_power(allowance, code);
    if (cap < lowest) cap = lowest;
    if (cap > highest) cap = highest;
    if (cap > ref_power(limit, code)) cap = ref_power(limit, code);
    return cap;
  endfunction

  // Count the cycles in which each domain's conversion inputs held still
  localparam int unsigned SteadyW = unsigned'($clog2(ND + 3));
  typedef logic [SteadyW-1:0] steady_t;

  cur_t    [ND-1:0] past_limit_q;
  vcode_t  [ND-1:0] past_vcode_q;
  pwr_t    [ND-1:0] past_min_q;
  pwr_t    [ND-1:0] past_max_q;
  cur_t    [ND-1:0] past_allow_q;
  logic    [ND-1:0] past_valid_q;
  logic    [ND-1:0] past_active_q;
  steady_t [ND-1:0] steady_q;
  steady_t [ND-1:0] cap_steady_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_limit_q  <= '0;
      past_vcode_q  <= '0;
      past_min_q    <= '0;
      past_max_q    <= '0;
      past_allow_q  <= '0;
      past_valid_q  <= '0;
      past_active_q <= '0;
      steady_q      <= '0;
      cap_steady_q  <= '0;
    end else begin
      past_limit_q  <= sust_limit_i;
      past_vcode_q  <= vcode_i;
      past_min_q    <= cap_min_i;
      past_max_q    <= cap_max_i;
      past_allow_q  <= allow_q;
      past_valid_q  <= allow_valid_q;
      past_active_q <= allow_active_q;
      for (int unsigned d = 0; d < ND; d++) begin
        if (sust_limit_i[d] != past_limit_q[d] || vcode_i[d] != past_vcode_q[d]) begin
          steady_q[d] <= '0;
        end else if (steady_q[d] != steady_t'(ND + 2)) begin
          steady_q[d] <= steady_q[d] + 1'b1;
        end
        if (sust_limit_i[d] != past_limit_q[d] || vcode_i[d] != past_vcode_q[d]
            || cap_min_i[d] != past_min_q[d] || cap_max_i[d] != past_max_q[d]
            || allow_q[d] != past_allow_q[d] || allow_valid_q[d] != past_valid_q[d]
            || allow_active_q[d] != past_active_q[d]) begin
          cap_steady_q[d] <= '0;
        end else if (cap_steady_q[d] != steady_t'(ND + 2)) begin
          cap_steady_q[d] <= cap_steady_q[d] + 1'b1;
        end
      end
    end
  end

  for (genvar d = 0; d < ND; d++) begin : g_steady
    logic [63:0] steady_limit_pwr;
    logic [63:0] steady_cap;

    assign steady_limit_pwr = ref_power(64'(past_limit_q[d]), 64'(past_vcode_q[d]));
    assign steady_cap = ref_cap(
        64'(past_allow_q[d]),
        64'(past_limit_q[d]),
        64'(past_vcode_q[d]),
        64'(past_min_q[d]),
        64'(past_max_q[d])
    );

    a_cap_within_limit_power :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cap_valid_q[d] |-> cap_q[d] <= sust_pwr_q[d]);

    a_limit_power_steady :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        steady_q[d] >= steady_t'(ND + 1) |-> 64'(dom_sust_pwr_o[d]) == steady_limit_pwr);

    a_cap_steady :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cap_steady_q[d] >= steady_t'(ND + 1) && past_valid_q[d]
        |-> 64'(dom_cap_o[d]) == steady_cap && sust_active_o[d] == past_active_q[d]);
  end
`endif

endmodule
