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

  // Platform macro shapes
  localparam int unsigned WideDepth = 64;
  localparam int unsigned WideWidth = 256;
  localparam int unsigned WideAddrW = 6;
  localparam int unsigned SliceDepth = 128;
  localparam int unsigned SliceWidth = 64;
  localparam int unsigned SliceAddrW = 7;

  // Arrays of 4,096 bits and more go to the platform macros, which have one
  // port, a one-cycle read, no write mask, and read data that is valid only
  // in the cycle after a read
  if (Bits >= 4096) begin : g_macro
    if (Depth <= WideDepth && Width == WideWidth) begin : g_wide
      logic [WideAddrW-1:0] macro_addr;

      assign macro_addr = WideAddrW'(addr_i);

      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end else if (Depth <= SliceDepth && Width % SliceWidth == 0) begin : g_slices
      logic [SliceAddrW-1:0] macro_addr;

      assign macro_addr = SliceAddrW'(addr_i);

      // Place one macro per 64-bit slice of the word
      for (genvar s = 0; s < int'(Width / SliceWidth); s++) begin : g_slice
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_i[s*SliceWidth+:SliceWidth]),
            .rd_out (rdata_o[s*SliceWidth+:SliceWidth])
        );
      end
    end else begin : g_unsupported
      $error("kpc_ram_sp: no macro for %0d words of %0d bits", Depth, Width);
    end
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
