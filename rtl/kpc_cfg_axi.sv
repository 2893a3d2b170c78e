// Configuration port front end

module kpc_cfg_axi
  import kpc_pkg::*;
#(
    parameter type axi_req_t = axi_lite_req_t,
    parameter type axi_rsp_t = axi_lite_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  axi_req_t   axi_req_i,
    output axi_rsp_t   axi_rsp_o,
    // Write request, one cycle after the later of AW and W
    output logic       wr_valid_o,
    output map_addr_t  wr_addr_o,
    output map_data_t  wr_data_o,
    output map_strb_t  wr_strb_o,
    output requester_t wr_user_o,
    input  logic       wr_done_i,
    input  logic       wr_err_i,
    // Read request, one cycle after AR
    output logic       rd_valid_o,
    output map_addr_t  rd_addr_o,
    output requester_t rd_user_o,
    input  logic       rd_done_i,
    input  logic       rd_err_i,
    input  map_data_t  rd_data_i
);

  // Ready stays low in the first cycle after reset
  logic       live_q;

  logic       aw_full_q;
  logic       w_full_q;
  logic       wr_issued_q;
  map_addr_t  aw_addr_q;
  requester_t aw_user_q;
  map_data_t  w_data_q;
  map_strb_t  w_strb_q;
  logic       b_valid_q;
  axi_resp_e  b_resp_q;

  logic       ar_full_q;
  logic       rd_issued_q;
  map_addr_t  ar_addr_q;
  requester_t ar_user_q;
  logic       r_valid_q;
  axi_resp_e  r_resp_q;
  map_data_t  r_data_q;

  logic       aw_ready;
  logic       w_ready;
  logic       ar_ready;
  logic       aw_fire;
  logic       w_fire;
  logic       b_fire;
  logic       ar_fire;
  logic       r_fire;

  // Gate readies with the reset itself, so the port is quiet from the moment reset asserts
  assign aw_ready = rst_ni && live_q && !aw_full_q;
  assign w_ready  = rst_ni && live_q && !w_full_q;
  assign ar_ready = rst_ni && live_q && !ar_full_q;
  assign aw_fire  = aw_ready && axi_req_i.aw_valid;
  assign w_fire   = w_ready && axi_req_i.w_valid;
  assign b_fire   = b_valid_q && axi_req_i.b_ready;
  assign ar_fire  = ar_ready && axi_req_i.ar_valid;
  assign r_fire   = r_valid_q && axi_req_i.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Capture AW and W in either order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q   <= 1'b0;
      w_full_q    <= 1'b0;
      wr_issued_q <= 1'b0;
      aw_addr_q   <= '0;
      aw_user_q   <= '0;
      w_data_q    <= '0;
      w_strb_q    <= '0;
      b_valid_q   <= 1'b0;
      b_resp_q    <= RespOkay;
    end else begin
      if (aw_fire) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= axi_req_i.aw.addr;
        aw_user_q <= axi_req_i.aw.user;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
        w_data_q <= axi_req_i.w.data;
        w_strb_q <= axi_req_i.w.strb;
      end
      if (wr_valid_o) begin
        wr_issued_q <= 1'b1;
      end
      if (wr_done_i) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_err_i ? RespSlverr : RespOkay;
      end
      if (b_fire) begin
        aw_full_q   <= 1'b0;
        w_full_q    <= 1'b0;
        wr_issued_q <= 1'b0;
        b_valid_q   <= 1'b0;
      end
    end
  end

  // Hold the read until R is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q   <= 1'b0;
      rd_issued_q <= 1'b0;
      ar_addr_q   <= '0;
      ar_user_q   <= '0;
      r_valid_q   <= 1'b0;
      r_resp_q    <= RespOkay;
      r_data_q    <= '0;
    end else begin
      if (ar_fire) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= axi_req_i.ar.addr;
        ar_user_q <= axi_req_i.ar.user;
      end
      if (rd_valid_o) begin
        rd_issued_q <= 1'b1;
      end
      if (rd_done_i) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= rd_err_i ? RespSlverr : RespOkay;
        r_data_q  <= rd_err_i ? '0 : rd_data_i;
      end
      if (r_fire) begin
        ar_full_q   <= 1'b0;
        rd_issued_q <= 1'b0;
        r_valid_q   <= 1'b0;
      end
    end
  end

  assign wr_valid_o = aw_full_q && w_full_q && !wr_issued_q;
  assign wr_addr_o  = aw_addr_q;
  assign wr_data_o  = w_data_q;
  assign wr_strb_o  = w_strb_q;
  assign wr_user_o  = aw_user_q;
  assign rd_valid_o = ar_full_q && !rd_issued_q;
  assign rd_addr_o  = ar_addr_q;
  assign rd_user_o  = ar_user_q;

  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready  = w_ready;
    axi_rsp_o.b_valid  = rst_ni && b_valid_q;
    axi_rsp_o.b_resp   = b_resp_q;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r_valid  = rst_ni && r_valid_q;
    axi_rsp_o.r.resp   = r_resp_q;
    axi_rsp_o.r.data   = r_data_q;
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) (!rst_ni || !live_q) |-> !(aw_ready || w_ready || ar_ready));

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid && !aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.w_valid && !w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ));
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid && !ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ));
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !axi_req_i.b_ready |=> b_valid_q && $stable(
      b_resp_q
  ));
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q && !axi_req_i.r_ready |=> r_valid_q && $stable(
      r_resp_q
  ) && $stable(
      r_data_q
  ));

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> !aw_ready && !w_ready);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> !ar_ready);
  a_write_issued_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |=> !wr_valid_o);
  a_read_issued_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |=> !rd_valid_o);
  a_write_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_i |-> wr_issued_q && !b_valid_q);
  a_read_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done_i |-> (rd_valid_o || rd_issued_q) && !r_valid_q);
`endif

endmodule
