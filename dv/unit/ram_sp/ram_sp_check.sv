// RAM wrapper checker

module ram_sp_check #(
    parameter  string       Name  = "ram",
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input logic clk_i
);

  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  kpc_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // Reference contents, written only when the test writes
  logic [Width-1:0] mem_ref             [Depth];
  bit               known               [Depth];

  // Read of the last step, checked in the cycle after it
  bit               read_pending = 1'b0;
  int               read_at = 0;

  // Check counts, read by the testbench
  int               checks = 0;
  int               errors = 0;

  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int i = 0; i < 256; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word;
  endfunction

  // Drive one random access and note a read of a written word
  task automatic step();
    logic [255:0] data;
    req          = $urandom_range(0, 3) != 0;
    we           = 1'($urandom_range(0, 1));
    read_at      = $urandom_range(0, Depth - 1);
    addr         = AddrW'(read_at);
    data         = random_word();
    wdata        = data[Width-1:0];

    // Note a read of a written word, or write the reference
    read_pending = req && !we && known[read_at];
    if (req && we) begin
      mem_ref[read_at] = wdata;
      known[read_at]   = 1'b1;
    end
  endtask

  // Check the read of the last step, where the data is valid
  task automatic check();
    if (!read_pending) return;
    checks++;
    if (rdata !== mem_ref[read_at]) begin
      errors++;
      $display("ERROR %s word %0d read %h expected %h", Name, read_at, rdata, mem_ref[read_at]);
    end
  endtask

endmodule
