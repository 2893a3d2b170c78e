// RAM wrapper testbench

module tb_ram_sp;

  logic clk = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  // One shape per branch of the wrapper
  localparam int FlopDepth = 64;
  localparam int FlopWidth = 32;
  localparam int WideDepth = 64;
  localparam int WideWidth = 256;
  localparam int SliceDepth = 32;
  localparam int SliceWidth = 128;

  logic                  flop_req, flop_we;
  logic [           5:0] flop_addr;
  logic [FlopWidth-1:0]  flop_wdata, flop_rdata;
  logic                  wide_req, wide_we;
  logic [           5:0] wide_addr;
  logic [WideWidth-1:0]  wide_wdata, wide_rdata;
  logic                  slice_req, slice_we;
  logic [           4:0] slice_addr;
  logic [SliceWidth-1:0] slice_wdata, slice_rdata;

  kpc_ram_sp #(
      .Depth(FlopDepth),
      .Width(FlopWidth)
  ) u_flop (
      .clk_i  (clk),
      .req_i  (flop_req),
      .we_i   (flop_we),
      .addr_i (flop_addr),
      .wdata_i(flop_wdata),
      .rdata_o(flop_rdata)
  );

  kpc_ram_sp #(
      .Depth(WideDepth),
      .Width(WideWidth)
  ) u_wide (
      .clk_i  (clk),
      .req_i  (wide_req),
      .we_i   (wide_we),
      .addr_i (wide_addr),
      .wdata_i(wide_wdata),
      .rdata_o(wide_rdata)
  );

  kpc_ram_sp #(
      .Depth(SliceDepth),
      .Width(SliceWidth)
  ) u_slice (
      .clk_i  (clk),
      .req_i  (slice_req),
      .we_i   (slice_we),
      .addr_i (slice_addr),
      .wdata_i(slice_wdata),
      .rdata_o(slice_rdata)
  );

  // Reference contents, written only when the test writes
  logic [FlopWidth-1:0]  flop_ref [FlopDepth];
  logic [WideWidth-1:0]  wide_ref [WideDepth];
  logic [SliceWidth-1:0] slice_ref[SliceDepth];
  bit flop_known[FlopDepth];
  bit wide_known[WideDepth];
  bit slice_known[SliceDepth];

  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int i = 0; i < 256; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word;
  endfunction

  // Drive one random access per array and check the read of the cycle before
  task automatic step(output bit flop_read, output int flop_at, output bit wide_read,
                      output int wide_at, output bit slice_read, output int slice_at);
    logic [255:0] data;
    flop_req   = $urandom_range(0, 3) != 0;
    flop_we    = $urandom_range(0, 1);
    flop_at    = $urandom_range(0, FlopDepth - 1);
    flop_addr  = 6'(flop_at);
    data       = random_word();
    flop_wdata = data[FlopWidth-1:0];
    flop_read  = flop_req && !flop_we && flop_known[flop_at];
    if (flop_req && flop_we) begin
      flop_ref[flop_at]   = flop_wdata;
      flop_known[flop_at] = 1'b1;
    end

    wide_req   = $urandom_range(0, 3) != 0;
    wide_we    = $urandom_range(0, 1);
    wide_at    = $urandom_range(0, WideDepth - 1);
    wide_addr  = 6'(wide_at);
    wide_wdata = random_word();
    wide_read  = wide_req && !wide_we && wide_known[wide_at];
    if (wide_req && wide_we) begin
      wide_ref[wide_at]   = wide_wdata;
      wide_known[wide_at] = 1'b1;
    end

    slice_req   = $urandom_range(0, 3) != 0;
    slice_we    = $urandom_range(0, 1);
    slice_at    = $urandom_range(0, SliceDepth - 1);
    slice_addr  = 5'(slice_at);
    data        = random_word();
    slice_wdata = data[SliceWidth-1:0];
    slice_read  = slice_req && !slice_we && slice_known[slice_at];
    if (slice_req && slice_we) begin
      slice_ref[slice_at]   = slice_wdata;
      slice_known[slice_at] = 1'b1;
    end
  endtask

  initial begin
    int seed;
    bit flop_read, wide_read, slice_read;
    int flop_at, wide_at, slice_at;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ram_sp: seed %0d, 20000 cycles of random single-port accesses", seed);

    // Check each read in the cycle after it, where the data is valid
    repeat (20000) begin
      step(flop_read, flop_at, wide_read, wide_at, slice_read, slice_at);
      @(posedge clk);
      #1;
      if (flop_read) begin
        checks++;
        if (flop_rdata !== flop_ref[flop_at]) begin
          errors++;
          $display("ERROR flop word %0d read %h expected %h", flop_at, flop_rdata, flop_ref[flop_at]);
        end
      end
      if (wide_read) begin
        checks++;
        if (wide_rdata !== wide_ref[wide_at]) begin
          errors++;
          $display("ERROR wide word %0d read %h expected %h", wide_at, wide_rdata, wide_ref[wide_at]);
        end
      end
      if (slice_read) begin
        checks++;
        if (slice_rdata !== slice_ref[slice_at]) begin
          errors++;
          $display("ERROR slice word %0d read %h expected %h", slice_at, slice_rdata,
                   slice_ref[slice_at]);
        end
      end
    end

    $display("tb_ram_sp: %0d reads checked, %0d errors", checks, errors);
    if (errors == 0 && checks > 10000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
