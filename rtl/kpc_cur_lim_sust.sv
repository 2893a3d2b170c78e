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
  // 0.08 W per A and code, scaled by 2^16 and rounded down so the cap errs low
  localparam logic [ScaleW-1:0] PwrPerCurCode = ScaleW'(5242);

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [RunW-1:0] run_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [RingCountW-1:0] ring_count_t;
  typedef logic [WlnW-1:0] wln_t;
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
    CapWait,
    CapScale,
    CapWrite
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
  logic        [       LnW-1:0] ln_q;
  wln_t                         wln_q;
  bucket_t                      head_q;
  cur_t                         limit_q;
  time_t                        divisor_q;
  vcode_t                       vcode_q;
  logic        [       QvW-1:0] qv_q;
  logic                         active_q;
  raw_t                         raw_q;
  pwr_t                         limit_pwr_q;
  pwr_t        [        ND-1:0] cap_q;
  pwr_t        [        ND-1:0] sust_pwr_q;
  logic        [        ND-1:0] cap_valid_q;
  logic        [        ND-1:0] sust_q;

  // Limit power refresh state
  dom_idx_t                     conv_dom_q;
  dom_idx_t                     conv_write_dom_q;
  logic        [       QvW-1:0] conv_qv_q;

  logic                         close;
  logic                         restart;
  ring_count_t                  new_window;
  ring_count_t                  kept_count;
  logic        [ND*BucketW-1:0] ram_wdata;
  logic        [ND*BucketW-1:0] ram_rdata;
  logic                         ram_req;
  logic                         ram_we;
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
  pwr_t                         raw_pwr;
  pwr_t                         cap_lo;
  pwr_t                         cap_hi;
  pwr_t                         cap_next;
  raw_t                         conv_raw;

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

  // The RAM output holds between accesses, so the word read at the close is
  // used over the eight update cycles without a copy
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
  assign ram_req  = close || (ring_state_q == RingRead && need_read_q);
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

  // Buckets in the averaging window, including the next one
  assign next_eff  = (count_q < window_q) ? count_q + 1'b1 : window_q;
  assign run_wide  = wln_t'(run_q[cap_dom_q]);
  assign head_full = (wln_q > run_wide) ? wln_q - run_wide : '0;

  // Cap engine, one domain at a time through the divider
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
  assign allowed  = (div_quot > bucket_t'(limit_q)) ? limit_q : cur_t'(div_quot);
  assign raw_pwr  = pwr_t'(raw_q >> ScaleShift);

  // Clamp to the management range, then to the limit's own power
  assign cap_lo   = (raw_pwr < cap_min_i[cap_dom_q]) ? cap_min_i[cap_dom_q] : raw_pwr;
  assign cap_hi   = (cap_lo > cap_max_i[cap_dom_q]) ? cap_max_i[cap_dom_q] : cap_lo;
  assign cap_next = (cap_hi > limit_pwr_q) ? limit_pwr_q : cap_hi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_state_q  <= CapIdle;
      cap_dom_q    <= '0;
      again_q      <= 1'b0;
      eff_window_q <= '0;
      ln_q         <= '0;
      wln_q        <= '0;
      head_q       <= '0;
      limit_q      <= '0;
      divisor_q    <= '0;
      vcode_q      <= '0;
      qv_q         <= '0;
      active_q     <= 1'b0;
      raw_q        <= '0;
      limit_pwr_q  <= '0;
      cap_q        <= '0;
      cap_valid_q  <= '0;
      sust_q       <= '0;
    end else begin
      if (ring_done_q && cap_state_q != CapIdle) begin
        again_q <= 1'b1;
      end
      case (cap_state_q)
        CapIdle: begin
          if (ring_done_q) begin
            cap_state_q  <= CapProduct;
            cap_dom_q    <= '0;
            eff_window_q <= next_eff;
          end
        end
        CapProduct: begin
          ln_q        <= LnW'(sust_limit_i[cap_dom_q]) * LnW'(bucket_windows_i);
          limit_q     <= sust_limit_i[cap_dom_q];
          divisor_q   <= bucket_windows_i;
          vcode_q     <= vcode_i[cap_dom_q];
          cap_state_q <= CapWindow;
        end
        CapWindow: begin
          wln_q       <= wln_t'(ln_q) * wln_t'(eff_window_q);
          cap_state_q <= CapHeadroom;
        end
        // Convert the limit itself while the divider runs
        CapHeadroom: begin
          head_q      <= (head_full > wln_t'({BucketW{1'b1}})) ? '1 : bucket_t'(head_full);
          qv_q        <= QvW'(limit_q) * QvW'(vcode_q);
          cap_state_q <= CapStart;
        end
        CapStart: begin
          raw_q       <= raw_t'(qv_q) * raw_t'(PwrPerCurCode);
          cap_state_q <= CapWait;
        end
        CapWait: begin
          limit_pwr_q <= raw_pwr;
          if (div_done) begin
            qv_q        <= QvW'(allowed) * QvW'(vcode_q);
            active_q    <= (allowed < limit_q);
            cap_state_q <= CapScale;
          end
        end
        CapScale: begin
          raw_q       <= raw_t'(qv_q) * raw_t'(PwrPerCurCode);
          cap_state_q <= CapWrite;
        end
        CapWrite: begin
          cap_q[cap_dom_q]       <= cap_next;
          cap_valid_q[cap_dom_q] <= 1'b1;
          sust_q[cap_dom_q]      <= active_q;
          if (cap_dom_q != dom_idx_t'(ND - 1)) begin
            cap_dom_q   <= cap_dom_q + 1'b1;
            cap_state_q <= CapProduct;
          end else if (again_q || ring_done_q) begin
            again_q      <= 1'b0;
            cap_dom_q    <= '0;
            eff_window_q <= next_eff;
            cap_state_q  <= CapProduct;
          end else begin
            cap_state_q <= CapIdle;
          end
        end
        default: cap_state_q <= CapIdle;
      endcase
    end
  end

  // Convert one domain's limit per cycle, in index order. The power does not
  // wait for a bucket, so the first allocation and every new voltage see it.
  assign conv_raw = raw_t'(conv_qv_q) * raw_t'(PwrPerCurCode);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_dom_q       <= '0;
      conv_write_dom_q <= '0;
      conv_qv_q        <= '0;
      sust_pwr_q       <= '0;
    end else begin
      conv_dom_q                   <= (conv_dom_q == dom_idx_t'(ND - 1)) ? '0 : conv_dom_q + 1'b1;
      conv_write_dom_q             <= conv_dom_q;
      conv_qv_q                    <= QvW'(sust_limit_i[conv_dom_q]) * QvW'(vcode_i[conv_dom_q]);
      sust_pwr_q[conv_write_dom_q] <= pwr_t'(conv_raw >> ScaleShift);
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

  a_cap_within_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_state_q == CapWrite |-> cap_next <= cap_max_i[cap_dom_q] && cap_next <= limit_pwr_q
      && (cap_next >= cap_min_i[cap_dom_q] || cap_min_i[cap_dom_q] > cap_max_i[cap_dom_q]
      || cap_min_i[cap_dom_q] > limit_pwr_q));

  a_allowance_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_state_q == CapWait && div_done |-> allowed <= limit_q);

  a_cap_within_limit_power :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_state_q == CapWrite |-> raw_pwr <= limit_pwr_q);

  // Count the cycles in which each domain's limit and code held still
  localparam int unsigned SteadyW = unsigned'($clog2(ND + 3));
  typedef logic [SteadyW-1:0] steady_t;

  cur_t    [ND-1:0] past_limit_q;
  vcode_t  [ND-1:0] past_vcode_q;
  steady_t [ND-1:0] steady_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_limit_q <= '0;
      past_vcode_q <= '0;
      steady_q     <= '0;
    end else begin
      past_limit_q <= sust_limit_i;
      past_vcode_q <= vcode_i;
      for (int unsigned d = 0; d < ND; d++) begin
        if (sust_limit_i[d] != past_limit_q[d] || vcode_i[d] != past_vcode_q[d]) begin
          steady_q[d] <= '0;
        end else if (steady_q[d] != steady_t'(ND + 2)) begin
          steady_q[d] <= steady_q[d] + 1'b1;
        end
      end
    end
  end

  for (genvar d = 0; d < ND; d++) begin : g_steady
    a_limit_power_steady :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        steady_q[d] >= steady_t'(ND + 1) |-> 64'(dom_sust_pwr_o[d])
        == (64'(past_limit_q[d]) * 64'(past_vcode_q[d]) * 64'd5242) >> 16);
  end
`endif

endmodule
