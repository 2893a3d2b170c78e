// Exchange primary properties in simulation

module tb_kpc_d2d_pri_sva;
  import kpc_pkg::*;

  localparam int unsigned NumCycles = 2000000;
  localparam int unsigned PeriodCycles = 300;
  localparam int unsigned GrantLatency = 6;
  localparam int unsigned ReportLatency = 9;
  localparam int unsigned AllocCycles = 40;
  localparam int unsigned CutCycles = 25;
  localparam int unsigned SumW = PwrW + 2;

  typedef logic [SumW-1:0] sum_t;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      active = 1'b0;
  logic      link = 1'b0;
  d2d_regs_t regs = '0;
  pwr_t      socket_pre = '0;
  logic      boundary = 1'b0;
  logic      cut_ok = 1'b0;
  logic      alloc_done = 1'b0;
  logic      cut_done = 1'b0;
  pwr_t      claim_guar = '0;
  pwr_t      claim_total = '0;
  logic      report;
  d2d_msg_t  report_msg;
  logic      ready = 1'b0;

  logic      active_q;
  logic      grant_valid_q;
  logic      link_q;
  pwr_t      socket_q;
  logic      link_fall;
  logic      socket_change;
  logic      grant_sent;

  pwr_t      die_limit;
  logic      grant_valid;
  d2d_msg_t  grant_msg;
  logic      peer_valid;
  logic      outstanding;
  d2d_tag_t  grant_tag;
  pwr_t      reservation;
  pwr_t      grant_value;
  logic      cut;

  always #5 clk = ~clk;

  // Drive S, the link fall and the transfer as the exchange unit does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      grant_valid_q <= 1'b0;
      link_q        <= 1'b0;
      socket_q      <= '0;
    end else begin
      active_q      <= active;
      grant_valid_q <= grant_valid;
      link_q        <= link;
      socket_q      <= socket_pre;
    end
  end

  assign link_fall     = link_q && !link;
  assign socket_change = socket_pre != socket_q;
  assign grant_sent    = grant_valid && link && ready && active;

  kpc_d2d_pri u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .active_i       (active),
      .link_i         (link),
      .link_fall_i    (link_fall),
      .regs_i         (regs),
      .socket_pre_i   (socket_pre),
      .socket_i       (socket_q),
      .socket_change_i(socket_change),
      .boundary_i     (boundary),
      .cut_ok_i       (cut_ok),
      .alloc_done_i   (alloc_done),
      .cut_done_i     (cut_done),
      .claim_guar_i   (claim_guar),
      .claim_total_i  (claim_total),
      .die_limit_o    (die_limit),
      .cut_o          (cut),
      .report_i       (report),
      .report_msg_i   (report_msg),
      .grant_sent_i   (grant_sent),
      .grant_valid_o  (grant_valid),
      .grant_msg_o    (grant_msg),
      .peer_valid_o   (peer_valid),
      .outstanding_o  (outstanding),
      .oversub_o      (),
      .grant_tag_o    (grant_tag),
      .reservation_o  (reservation),
      .holding_o      (),
      .grant_o        (grant_value),
      .peer_guar_o    (),
      .peer_demand_o  (),
      .grant_sent_o   (),
      .resend_o       (),
      .silent_o       (),
      .oversub_evt_o  ()
  );

  // Peer-claims-valid flag, tag counter and latest report tag of the specification
  logic     activate;
  logic     forget;
  logic     flag_q;
  d2d_tag_t tag_q;
  d2d_tag_t report_tag_q;

  assign activate = active && !active_q;
  assign forget   = !active || activate || !link;

  // Outstanding grant and the largest grant offered since the last acknowledgement
  logic     out_valid_q;
  d2d_tag_t out_tag_q;
  pwr_t     out_value_q;
  pwr_t     unacked_q;
  logic     cur_valid;
  d2d_tag_t cur_tag;
  pwr_t     cur_value;
  logic     ack;
  logic     new_grant;
  pwr_t     unacked;

  always_comb begin
    cur_valid = out_valid_q || grant_valid;
    cur_tag = grant_valid ? grant_msg.tag : out_tag_q;
    cur_value = grant_valid ? grant_msg.value : out_value_q;
    ack = report && !activate && cur_valid && report_msg.tag == cur_tag &&
        report_msg.value == cur_value;
    new_grant = grant_valid && !(out_valid_q && grant_msg.tag == out_tag_q);
    unacked = (grant_valid && grant_msg.value > unacked_q) ? grant_msg.value : unacked_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q       <= 1'b0;
      tag_q        <= '0;
      report_tag_q <= '0;
      out_valid_q  <= 1'b0;
      out_tag_q    <= '0;
      out_value_q  <= '0;
      unacked_q    <= '0;
    end else begin
      flag_q <= active && !activate && link && (flag_q || report);
      if (!active) begin
        tag_q        <= '0;
        report_tag_q <= '0;
      end else begin
        if (report && !activate) report_tag_q <= report_msg.tag;
        if (report && !activate && !flag_q) begin
          tag_q <= report_msg.tag;
        end else if (new_grant) begin
          tag_q <= grant_msg.tag;
        end
      end
      if (forget || ack) begin
        out_valid_q <= 1'b0;
        unacked_q   <= '0;
      end else begin
        if (grant_valid) begin
          out_valid_q <= 1'b1;
          out_tag_q   <= grant_msg.tag;
          out_value_q <= grant_msg.value;
        end
        unacked_q <= unacked;
      end
    end
  end

  // Reservations read by the running and the published allocation or cut, and the least in
  // force. Budgets published outside the primary role reserved nothing, so they count as having
  // read 0.
  logic run_valid_q;
  logic run_cut_q;
  pwr_t run_res_q;
  pwr_t pub_res_q;
  pwr_t in_force;
  pwr_t newest_res;
  logic publish;

  assign publish = run_valid_q && (run_cut_q ? cut_done : alloc_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_cut_q   <= 1'b0;
      run_res_q   <= '0;
      pub_res_q   <= '0;
    end else if (!active) begin
      run_valid_q <= 1'b0;
      pub_res_q   <= '0;
    end else begin
      if (publish) begin
        run_valid_q <= 1'b0;
        pub_res_q   <= run_res_q;
      end
      if (boundary || cut) begin
        run_valid_q <= 1'b1;
        run_cut_q   <= cut;
        run_res_q   <= reservation;
      end
    end
  end

  assign in_force   = (run_valid_q && run_res_q < pub_res_q) ? run_res_q : pub_res_q;
  assign newest_res = run_valid_q ? run_res_q : pub_res_q;

  // Primary's limit within S less R
  sum_t limit_sum;
  sum_t exposure;
  pwr_t limit_expected;

  always_comb begin
    limit_sum = sum_t'(die_limit) + sum_t'(reservation);
    exposure = sum_t'(die_limit) + sum_t'(unacked);
    limit_expected = (reservation > socket_q) ? '0 : socket_q - reservation;
  end

  // Properties of the proof
  a_pri_limit_within_socket :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> die_limit == '0 || limit_sum <= sum_t'(socket_q));

  a_pri_limit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> die_limit == limit_expected);

  a_pri_exposure :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> die_limit == '0 || exposure <= sum_t'(socket_q));

  a_pri_reservation_covers :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> reservation >= unacked);

  a_pri_offered_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> outstanding && grant_msg.tag == grant_tag && grant_msg.value == grant_value);

  a_pri_grant_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grant_msg.kind == MsgGrant && grant_msg.guar == '0 && grant_msg.demand == '0);

  a_pri_resend_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && out_valid_q && grant_msg.tag == out_tag_q |-> grant_msg.value == out_value_q);

  a_pri_grant_in_force :
  assert property (@(posedge clk) disable iff (!rst_n) new_grant |-> grant_msg.value <= in_force);

  a_pri_new_tag :
  assert property (@(posedge clk) disable iff (!rst_n) new_grant |-> grant_msg.tag == tag_q + 1'b1);

  a_pri_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n) new_grant |-> grant_msg.tag != report_tag_q);

  a_pri_outstanding_status :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> outstanding == cur_valid);

  a_pri_peer_valid :
  assert property (@(posedge clk) disable iff (!rst_n) peer_valid == flag_q);

  a_pri_no_grant_without_peer :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid || outstanding |-> flag_q);

  a_pri_no_split_without_peer :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.u_split.start_i |-> flag_q || report);

  a_pri_split_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) forget |-> u_dut.u_split.abort_i);

  a_pri_cut_above_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut |-> active && !activate && reservation > newest_res);

  a_pri_cut_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_ok && active && !activate && reservation > newest_res |-> cut);

  a_pri_cut_ok :
  assert property (@(posedge clk) disable iff (!rst_n) !cut_ok |-> !cut);

  // Grant and report channels with a fixed latency, losing messages now and then
  logic        [ GrantLatency-1:0] grant_pipe_valid = '0;
  d2d_msg_t    [ GrantLatency-1:0] grant_pipe_msg = '0;
  logic        [ReportLatency-1:0] report_pipe_valid = '0;
  d2d_msg_t    [ReportLatency-1:0] report_pipe_msg = '0;
  int unsigned                     loss_percent = 5;

  // Secondary's latest grant, holding and claims
  d2d_tag_t                        peer_tag = '0;
  pwr_t                            peer_grant = '0;
  pwr_t                            peer_extra = '0;
  pwr_t                            peer_guar = '0;
  pwr_t                            peer_demand = '0;
  logic                            peer_report_due = 1'b0;
  pwr_t                            peer_holding;
  d2d_msg_t                        peer_report;

  always_comb begin
    peer_holding = peer_grant + peer_extra;
    peer_report = '0;
    peer_report.kind = MsgReport;
    peer_report.tag = peer_tag;
    peer_report.value = peer_holding;
    peer_report.guar = peer_guar;
    peer_report.demand = peer_demand;
  end

  always @(posedge clk) begin
    logic report_out;
    d2d_msg_t stray;
    report_out = 1'b0;
    grant_pipe_valid <= {
      grant_pipe_valid[GrantLatency-2:0], grant_sent && ($urandom_range(99) >= loss_percent)
    };
    grant_pipe_msg <= {grant_pipe_msg[GrantLatency-2:0], grant_msg};
    if (!link) begin
      grant_pipe_valid  <= '0;
      report_pipe_valid <= '0;
      peer_report_due   <= 1'b1;
    end else begin
      // Take the latest grant and answer it
      if (grant_pipe_valid[GrantLatency-1]) begin
        peer_tag        <= grant_pipe_msg[GrantLatency-1].tag;
        peer_grant      <= grant_pipe_msg[GrantLatency-1].value;
        peer_report_due <= 1'b1;
      end
      if ((peer_report_due && $urandom_range(3) == 0) || $urandom_range(199) == 0) begin
        report_out = 1'b1;
        peer_report_due <= 1'b0;
      end
      report_pipe_valid <= {
        report_pipe_valid[ReportLatency-2:0], report_out && ($urandom_range(99) >= loss_percent)
      };
      report_pipe_msg <= {report_pipe_msg[ReportLatency-2:0], peer_report};

      // Send a report with any tag and holding now and then
      if (!report_out && $urandom_range(999) == 0) begin
        stray = '0;
        stray.kind = MsgReport;
        stray.tag = d2d_tag_t'($urandom);
        stray.value = draw_pwr(20000);
        stray.guar = draw_pwr(30000);
        stray.demand = draw_pwr(60000);
        report_pipe_valid[0] <= 1'b1;
        report_pipe_msg[0]   <= stray;
      end
    end
  end

  // Deliver the reports
  always_comb begin
    report = link && active && report_pipe_valid[ReportLatency-1];
    report_msg = report_pipe_msg[ReportLatency-1];
  end

  // Count the cases reached
  int unsigned grants = 0;
  int unsigned acks = 0;
  int unsigned lowers = 0;
  int unsigned raises = 0;
  int unsigned resends = 0;
  int unsigned lost_outstanding = 0;
  int unsigned cuts = 0;
  int unsigned cut_publishes = 0;
  int unsigned held_requests = 0;
  int unsigned in_force_above = 0;
  pwr_t reservation_q = '0;
  logic quiet_q = 1'b0;
  logic cut_started = 1'b0;

  always @(posedge clk) begin
    reservation_q <= reservation;
    quiet_q <= active && !activate && link && !report;
    cut_started <= rst_n && cut;
    if (rst_n) begin
      if (cut) cuts++;
      if (publish && run_cut_q) cut_publishes++;
      if (active && !activate && !cut_ok && reservation > newest_res) held_requests++;
      if (active && in_force > reservation) in_force_above++;
      if (grant_sent) grants++;
      if (ack) acks++;
      if (new_grant && out_valid_q && grant_msg.value < out_value_q) lowers++;
      if (active && quiet_q && reservation > reservation_q) raises++;
      if (grant_valid && !grant_valid_q && out_valid_q && grant_msg.tag == out_tag_q) resends++;
      if (link_fall && cur_valid) lost_outstanding++;
    end
  end

  // Draw a power value around a scale
  function automatic pwr_t draw_pwr(input int unsigned scale);
    case ($urandom_range(
        5
    ))
      0: return pwr_t'($urandom_range(16));
      1: return pwr_t'($urandom) & pwr_t'('1);
      default: return pwr_t'($urandom_range(scale));
    endcase
  endfunction

  // Change the registers, S and the claims of both dies
  task automatic draw_setup();
    regs.role = RolePrimary;
    regs.weight_primary = die_weight_t'($urandom);
    regs.weight_secondary = die_weight_t'($urandom);
    regs.peer_reserve = draw_pwr(20000);
    regs.uncapped_draw = draw_pwr(20000);
    regs.grant_step = ($urandom_range(2) == 0) ? '0 : draw_pwr(2000);
    regs.resend_interval = time_t'($urandom_range(400, 20));
    regs.silent_count = silent_count_t'($urandom_range(8, 1));
    socket_pre = pwr_t'($urandom_range(80000));
  endtask

  initial begin
    int unsigned phase;
    int unsigned cut_end;
    logic alloc_running;
    logic cut_running;
    logic cut_ready;
    alloc_running = 1'b0;
    cut_running = 1'b0;
    cut_ready = 1'b0;
    cut_end = 0;
    draw_setup();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      @(negedge clk);
      phase = cycle % PeriodCycles;

      // Run the cut that the primary started at the last edge
      if (cut_started) begin
        alloc_running = 1'b1;
        cut_running = 1'b1;
        cut_end = cycle + CutCycles;
      end

      // Publish and start allocations as the allocator does, a cut only after a boundary
      // allocation published this period and with room for it before the next boundary
      alloc_done = alloc_running && !cut_running && (phase == AllocCycles);
      cut_done   = cut_running && (cycle == cut_end);
      if (alloc_done || cut_done || !active) begin
        alloc_running = 1'b0;
        cut_running   = 1'b0;
      end
      if (phase == 0) cut_ready = 1'b0;
      if (alloc_done) cut_ready = 1'b1;
      boundary = active && !activate && (phase == 0);
      if (boundary) alloc_running = 1'b1;
      cut_ok = cut_ready && !alloc_running && (phase != 0) &&
          (phase + CutCycles + 5 < PeriodCycles) && ($urandom_range(3) != 0);
      if (alloc_done) begin
        claim_guar  = draw_pwr(30000);
        claim_total = claim_guar + draw_pwr(30000);
      end
      ready = ($urandom_range(3) != 0);

      // Move S, the peer's claims and holding now and then
      if ($urandom_range(999) == 0) socket_pre = pwr_t'($urandom_range(80000));
      if ($urandom_range(499) == 0) begin
        peer_guar   <= draw_pwr(30000);
        peer_demand <= draw_pwr(60000);
        peer_extra  <= ($urandom_range(3) == 0) ? draw_pwr(5000) : '0;
      end

      // Drop the link, change the role or reset now and then, with traffic the cycle after
      if (link && $urandom_range(4999) == 0) begin
        link = 1'b0;
      end else if (!link && $urandom_range(199) == 0) begin
        link = 1'b1;
      end
      if (!alloc_running && phase != 0 && $urandom_range(9999) == 0) begin
        active = !active;
        if (!active) draw_setup();
      end else if (!active && phase != 0 && $urandom_range(499) == 0) begin
        active = 1'b1;
      end
      if ($urandom_range(49999) == 0) begin
        rst_n = 1'b0;
        link  = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (cycle % 500000 == 499999) begin
        $display("[%0t] %0d cycles, %0d grants, %0d acknowledged", $time, cycle + 1, grants, acks);
      end
    end

    $display("%0d grants, %0d acknowledged, %0d lower, %0d raises, %0d resends", grants, acks,
             lowers, raises, resends);
    $display("%0d outstanding grants lost at link-down", lost_outstanding);
    $display("%0d cuts, %0d cut publishes, %0d cycles with a cut held, %0d with R below in force",
             cuts, cut_publishes, held_requests, in_force_above);
    if (grants < 200 || acks < 100 || lowers < 10 || raises < 10 || resends < 10 ||
        lost_outstanding == 0 || cuts < 10 || cut_publishes < 10 || held_requests == 0 ||
        in_force_above == 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
