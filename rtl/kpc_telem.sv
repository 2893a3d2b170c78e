// Energy, residency and interrupts

module kpc_telem
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type cnt_req_t = kpc_pkg::cnt_req_t,
    parameter type cnt_rsp_t = kpc_pkg::cnt_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  tick_t                           tick_i,
    input  glob_regs_t                      glob_i,
    input  logic                            win_valid_i,
    input  pwr_t       [  Cfg.NumParts-1:0] part_pwr_i,
    input  level_t     [  Cfg.NumCores-1:0] stretch_i,
    input  disp_t      [  Cfg.NumCores-1:0] dispatch_i,
    input  logic       [  Cfg.NumCores-1:0] droop_evt_i,
    input  logic       [Cfg.NumDomains-1:0] dom_therm_i,
    input  logic       [Cfg.NumDomains-1:0] peak_thr_i,
    input  logic       [Cfg.NumDomains-1:0] pred_evt_i,
    input  level_t     [Cfg.NumDomains-1:0] pred_level_i,
    input  d2d_evt_t                        d2d_evt_i,
    input  irq_vec_t                        irq_cause_i,
    input  irq_vec_t                        irq_clear_i,
    input  cnt_req_t                        cnt_req_i,
    output cnt_rsp_t                        cnt_rsp_o,
    output energy_t    [  Cfg.NumParts-1:0] energy_o,
    output irq_vec_t                        irq_status_o,
    output logic                            irq_o
);

  localparam int NC = Cfg.NumCores;
  localparam int ND = Cfg.NumDomains;
  localparam int NP = Cfg.NumParts;

  // Counter index map
  localparam int StretchBase = 0;
  localparam int LimitBase = StretchBase + int'(MaxCores);
  localparam int DroopBase = LimitBase + int'(MaxCores);
  localparam int ThermBase = DroopBase + int'(MaxCores);
  localparam int PeakBase = ThermBase + int'(MaxDomains);
  localparam int PredEvtBase = PeakBase + int'(MaxDomains);
  localparam int PredLevelBase = PredEvtBase + int'(MaxDomains);
  localparam int ExchangeBase = PredLevelBase + int'(MaxDomains);
  localparam int GrantSentIndex = ExchangeBase;
  localparam int ResendIndex = ExchangeBase + 1;
  localparam int ReportIndex = ExchangeBase + 2;
  localparam int LinkDownIndex = ExchangeBase + 3;
  localparam int NumCounters = ExchangeBase + 4;
  localparam int NumIndices = 2 ** CounterIdxW;

  // Counter array, four counters to a word
  localparam int Lanes = 4;
  localparam int LaneW = $clog2(Lanes);
  localparam int NumWords = NumIndices / Lanes;
  localparam int WordW = $clog2(NumWords);
  localparam int UsedWords = NumCounters / Lanes;
  localparam int StepW = $clog2(UsedWords + 1);

  typedef logic [WordW-1:0] word_t;
  typedef logic [StepW-1:0] step_t;
  typedef logic [LaneW-1:0] lane_t;
  typedef logic [CounterIdxW-1:0] index_t;
  typedef time_t win_count_t;
  localparam int WordBits = Lanes * int'(CounterW);

  typedef counter_t [Lanes-1:0] word_data_t;
  typedef logic [WordBits-1:0] word_raw_t;

  localparam word_t LastWord = word_t'(NumWords - 1);
  localparam lane_t LastLane = lane_t'(Lanes - 1);
  localparam step_t EndWord = step_t'(UsedWords);

  // Update phases of one word, port and adder use
  typedef enum logic [1:0] {
    PhaseRead  = 2'd0,  // read word k, add lane 3 of word k-1
    PhaseWrite = 2'd1,  // write word k-1, add lane 0 of word k
    PhaseLane1 = 2'd2,  // add lane 1, port free
    PhaseLane2 = 2'd3   // add lane 2, port free
  } phase_e;

  // Input conditions
  logic       [NumCounters-1:0] event_d;
  logic       [NumCounters-1:0] event_q;

  // Window counters
  win_count_t                   win_count_q   [NumIndices];
  index_t                       drain_index;
  logic                         drain;
  win_count_t                   drain_count;

  // Update engine
  logic                         clear_q;
  word_t                        clear_word_q;
  logic                         start_pend_q;
  logic                         start;
  logic                         update_q;
  step_t                        word_q;
  word_t                        cur_word;
  word_t                        prev_word;
  phase_e                       phase_q;
  word_data_t                   wbuf_q;
  counter_t                     add_in;
  counter_t                     add_out;
  logic                         upd_read;
  logic                         upd_write;
  logic                         port_busy;

  // Counter array port
  logic                         ram_req;
  logic                         ram_we;
  word_t                        ram_addr;
  word_data_t                   ram_wdata;
  word_data_t                   ram_rdata;
  word_raw_t                    ram_wdata_raw;
  word_raw_t                    ram_rdata_raw;

  // Counter reads
  logic                         req_pend_q;
  index_t                       req_index_q;
  logic                         req_any;
  index_t                       req_index;
  logic                         serve;
  logic                         serve_ram;
  logic                         rd_valid_q;
  lane_t                        rd_lane_q;
  logic                         rd_zero_q;
  cnt_rsp_t                     rsp_q;

  // Energy and interrupts
  energy_t    [         NP-1:0] energy_q;
  irq_vec_t                     cause;
  irq_vec_t                     status_d;
  irq_vec_t                     status_q;
  logic                         irq_q;

  logic                         unused_tick;

  assign unused_tick = tick_i.period ^ tick_i.bucket;

  // Register the input conditions
  always_comb begin
    event_d = '0;
    for (int c = 0; c < NC; c++) begin
      event_d[StretchBase+c] = stretch_i[c] != '0;
      event_d[LimitBase+c]   = dispatch_i[c] < DispFull;
      event_d[DroopBase+c]   = droop_evt_i[c];
    end
    for (int d = 0; d < ND; d++) begin
      event_d[ThermBase+d] = dom_therm_i[d];
      event_d[PeakBase+d] = peak_thr_i[d];
      event_d[PredEvtBase+d] = pred_evt_i[d];
      event_d[PredLevelBase+d] = pred_level_i[d] != '0;
    end
    event_d[GrantSentIndex] = d2d_evt_i.grant_sent;
    event_d[ResendIndex]    = d2d_evt_i.resend;
    event_d[ReportIndex]    = d2d_evt_i.report_rx;
    event_d[LinkDownIndex]  = d2d_evt_i.link_down;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  // Count each window, restarting from this cycle's event when drained
  for (genvar i = 0; i < NumIndices; i++) begin : g_win_count
    if (i < NumCounters) begin : g_used
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          win_count_q[i] <= '0;
        end else if (drain && drain_index == index_t'(i)) begin
          win_count_q[i] <= win_count_t'(event_q[i]);
        end else if (event_q[i]) begin
          win_count_q[i] <= win_count_q[i] + 1'b1;
        end
      end
    end else begin : g_unused
      assign win_count_q[i] = '0;
    end
  end

  // Clear the array after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q      <= 1'b1;
      clear_word_q <= '0;
    end else if (clear_q) begin
      clear_word_q <= clear_word_q + 1'b1;
      if (clear_word_q == LastWord) begin
        clear_q <= 1'b0;
      end
    end
  end

  // Start the update at the window strobe
  assign start = (tick_i.window || start_pend_q) && !clear_q && !update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pend_q <= 1'b0;
      update_q     <= 1'b0;
      word_q       <= '0;
      phase_q      <= PhaseRead;
    end else begin
      if (start) begin
        start_pend_q <= 1'b0;
      end else if (tick_i.window) begin
        start_pend_q <= 1'b1;
      end

      if (start) begin
        update_q <= 1'b1;
        word_q   <= '0;
        phase_q  <= PhaseRead;
      end else if (update_q) begin
        unique case (phase_q)
          PhaseRead:  phase_q <= PhaseWrite;
          PhaseWrite: phase_q <= PhaseLane1;
          PhaseLane1: phase_q <= PhaseLane2;
          PhaseLane2: phase_q <= PhaseRead;
        endcase
        if (phase_q == PhaseLane2) begin
          word_q <= word_q + 1'b1;
        end
        if (phase_q == PhaseWrite && word_q == EndWord) begin
          update_q <= 1'b0;
        end
      end
    end
  end

  // Name the array words of the update step. The step runs one past the
  // last word, which with every word in use needs a bit more than the address.
  assign cur_word  = word_t'(word_q);
  assign prev_word = word_t'(word_q - 1'b1);

  // Drain one window counter per cycle into the shared adder
  always_comb begin
    drain       = 1'b0;
    drain_index = '0;
    add_in      = '0;
    if (update_q) begin
      unique case (phase_q)
        PhaseRead: begin
          drain       = word_q != '0;
          drain_index = {prev_word, LastLane};
          add_in      = wbuf_q[LastLane];
        end
        PhaseWrite: begin
          drain       = word_q != EndWord;
          drain_index = {cur_word, lane_t'(0)};
          add_in      = ram_rdata[0];
        end
        PhaseLane1: begin
          drain       = 1'b1;
          drain_index = {cur_word, lane_t'(1)};
          add_in      = wbuf_q[1];
        end
        PhaseLane2: begin
          drain       = 1'b1;
          drain_index = {cur_word, lane_t'(2)};
          add_in      = wbuf_q[2];
        end
      endcase
    end
  end

  assign drain_count = win_count_q[drain_index];
  assign add_out     = add_in + CounterW'(drain_count);

  always_ff @(posedge clk_i) begin
    if (drain) begin
      if (phase_q == PhaseWrite) begin
        wbuf_q    <= ram_rdata;
        wbuf_q[0] <= add_out;
      end else begin
        wbuf_q[drain_index[LaneW-1:0]] <= add_out;
      end
    end
  end

  // Share the port between the update, the clear and the reads
  assign upd_read  = update_q && phase_q == PhaseRead && word_q != EndWord;
  assign upd_write = update_q && phase_q == PhaseWrite && word_q != '0;
  assign port_busy = clear_q || (update_q && (phase_q == PhaseRead || upd_write));

  assign req_any   = cnt_req_i.valid || req_pend_q;
  assign req_index = req_pend_q ? req_index_q : cnt_req_i.index;
  assign serve     = req_any && (clear_q || !port_busy);
  assign serve_ram = serve && !clear_q;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (clear_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = clear_word_q;
    end else if (upd_read) begin
      ram_req  = 1'b1;
      ram_addr = cur_word;
    end else if (upd_write) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = prev_word;
      ram_wdata = wbuf_q;
    end else if (serve_ram) begin
      ram_req  = 1'b1;
      ram_addr = req_index[CounterIdxW-1:LaneW];
    end
  end

  kpc_ram_sp #(
      .Depth(NumWords),
      .Width(WordBits)
  ) u_counters (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata_raw),
      .rdata_o(ram_rdata_raw)
  );

  assign ram_wdata_raw = word_raw_t'(ram_wdata);
  assign ram_rdata     = word_data_t'(ram_rdata_raw);

  // Answer counter reads two cycles after the array is read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pend_q  <= 1'b0;
      req_index_q <= '0;
      rd_valid_q  <= 1'b0;
      rd_lane_q   <= '0;
      rd_zero_q   <= 1'b0;
      rsp_q       <= '0;
    end else begin
      if (serve) begin
        req_pend_q <= 1'b0;
      end else if (cnt_req_i.valid) begin
        req_pend_q  <= 1'b1;
        req_index_q <= cnt_req_i.index;
      end

      rd_valid_q <= serve;
      if (serve) begin
        rd_lane_q <= req_index[LaneW-1:0];
        rd_zero_q <= clear_q || (int'(req_index) >= NumCounters);
      end

      rsp_q.valid <= rd_valid_q;
      if (rd_valid_q) begin
        rsp_q.data <= rd_zero_q ? '0 : ram_rdata[rd_lane_q];
      end
    end
  end

  assign cnt_rsp_o = rsp_q;

  // Accumulate energy each window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_q <= '0;
    end else if (win_valid_i) begin
      for (int p = 0; p < NP; p++) begin
        energy_q[p] <= energy_q[p] + EnergyW'(part_pwr_i[p]);
      end
    end
  end

  assign energy_o = energy_q;

  // Add the exchange causes
  always_comb begin
    cause                 = irq_cause_i;
    cause[IrqLinkLost]    = irq_cause_i[IrqLinkLost] | d2d_evt_i.link_lost;
    cause[IrqSilent]      = irq_cause_i[IrqSilent] | d2d_evt_i.silent;
    cause[IrqSockOversub] = irq_cause_i[IrqSockOversub] | d2d_evt_i.oversub;
  end

  // Set status on cause, clear on write one, set wins
  assign status_d = (status_q & ~irq_clear_i) | cause;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      irq_q    <= |(status_d & glob_i.irq_en);
    end
  end

  assign irq_status_o = status_q;
  assign irq_o        = irq_q;

  // Assertions
`ifndef SYNTHESIS
  // Disable iff on the asynchronous reset is intended for these checks
  /* verilator lint_off SYNCASYNCNET */
  localparam int RspBound = 4;
  typedef logic [$clog2(RspBound):0] rsp_wait_t;
  rsp_wait_t rsp_wait_q;
  logic      outstanding_q;

  // Track the outstanding read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      rsp_wait_q    <= '0;
    end else begin
      if (cnt_req_i.valid) begin
        outstanding_q <= 1'b1;
        rsp_wait_q    <= '0;
      end else if (rsp_q.valid) begin
        outstanding_q <= 1'b0;
      end else if (outstanding_q) begin
        rsp_wait_q <= rsp_wait_q + 1'b1;
      end
    end
  end

  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cnt_req_i.valid |-> !outstanding_q || rsp_q.valid);
  a_response_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q |-> rsp_wait_q < rsp_wait_t'(RspBound));
  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_q.valid |-> outstanding_q);
  a_update_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_i.window |-> !update_q);
  a_port_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {clear_q, upd_read, upd_write, serve_ram}
  ));
  a_status_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cause != '0 |=> (status_q & $past(
      cause
  )) == $past(
      cause
  ));

  for (genvar i = 0; i < NumCounters; i++) begin : g_no_wrap
    a_win_count_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) event_q[i] |-> win_count_q[i] != '1);
  end

  initial begin
    assert (NC <= int'(MaxCores) && ND <= int'(MaxDomains))
    else $error("kpc_telem: the counter map holds %0d cores and %0d domains", MaxCores, MaxDomains);
    assert (NumCounters <= NumIndices && NumCounters % Lanes == 0)
    else $error("kpc_telem: %0d counters do not fill whole words of the index range", NumCounters);
    assert (NumCounters == int'(CounterCount))
    else $error("kpc_telem: %0d counters, the register map reads %0d", NumCounters, CounterCount);
  end
`endif

endmodule
