// Behaviour shared by the RAM macro models

module fakeram7_model #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    output logic [Width-1:0] rd_out,
    input  logic [AddrW-1:0] addr_in,
    input  logic             we_in,
    input  logic [Width-1:0] wd_in,
    input  logic             clk,
    input  logic             ce_in
);

  logic [Width-1:0] mem[Depth];

  // Give unknown read data, so that no design may rely on the output holding.
  // Two-state simulation has no X, so a free-running generator of the model's
  // own stands in for it and leaves the testbench's random sequence alone.
`ifdef VERILATOR
  localparam logic [63:0] Mult = 64'h5851_f42d_4c95_7f2d;
  localparam logic [63:0] Incr = 64'h1405_7b7e_f767_814f;
  logic [63:0] noise_q;

  always_ff @(posedge clk) begin
    noise_q <= noise_q * Mult + Incr;
  end

  function automatic logic [Width-1:0] unknown_word();
    logic [Width-1:0] word;
    for (int i = 0; i < int'(Width); i += 64) begin
      word[i+:64] = noise_q ^ 64'(i);
    end
    return word;
  endfunction
`else
  function automatic logic [Width-1:0] unknown_word();
    return 'x;
  endfunction
`endif

  // Read or write one word; the output is valid only after a read
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= unknown_word();
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= unknown_word();
    end
  end

endmodule
