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

  // Give unknown read data, so that no design may rely on the output holding
  function automatic logic [Width-1:0] unknown_word();
`ifdef VERILATOR
    logic [Width-1:0] word;
    for (int i = 0; i < int'(Width); i += 32) begin
      word[i+:32] = $urandom;
    end
    return word;
`else
    return 'x;
`endif
  endfunction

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
