// Simulation model of the fakeram7_128x64 macro

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [  6:0] addr_in,
    input  logic         we_in,
    input  logic [63:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  logic [63:0] mem[128];

  // Give unknown read data, so that no design may rely on the output holding
  function automatic logic [63:0] unknown_word();
`ifdef VERILATOR
    logic [63:0] word;
    for (int i = 0; i < 64; i += 32) begin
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
