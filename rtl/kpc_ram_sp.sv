// Single-port RAM wrapper

module kpc_ram_sp #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned Bits = Depth * Width;

  if (Bits > 4096) begin : g_macro
`ifdef KPC_ASAP7
    // Map to the platform macro, single port, one-cycle read, no write mask
    if (Depth == 64 && Width == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end else begin : g_unsupported
      $error("kpc_ram_sp: no macro for this shape");
    end
`else
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
