// Unit testbench of the one-port RAM wrapper at its macro shapes, against an array model.
module tb_ram_sp;

  // SHAPES
  // Each shape names the branch of the wrapper that it must elaborate to,
  // checked by the hierarchical references at the end.
  localparam int SHAPES = 6;
  localparam int DEPTHS[SHAPES] = '{512, 512, 64, 64, 64, 512};
  localparam int WIDTHS[SHAPES] = '{7, 8, 45, 46, 44, 7};
  localparam int ARRAY_BITS[SHAPES] = '{3584, 4096, 8 * 64 * 45, 8 * 64 * 46, 8 * 64 * 44, 3584};
  localparam int MACROS[SHAPES] = '{1, 1, 0, 0, 0, 0};
  localparam int MIN_READS = 500;  // checked reads per shape

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  int cycles;
  int errors = 0;
  int checked[SHAPES];

  always @(posedge clk) cycle <= cycle + 1;

  // WRAPPERS AND MODELS
  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    localparam int D = DEPTHS[s];
    localparam int W = WIDTHS[s];
    localparam int AW = $clog2(D);

    logic en = 1'b0;
    logic we = 1'b0;
    logic [AW-1:0] addr = '0;
    logic [W-1:0] wdata = '0;
    logic [W-1:0] rdata;

    logic [W-1:0] model[D];
    logic [D-1:0] written = '0;
    logic pending = 1'b0;
    logic [W-1:0] expected;
    int reads = 0;

    lvl_ram_sp #(
        .DEPTH     (D),
        .WIDTH     (W),
        .ARRAY_BITS(ARRAY_BITS[s]),
        .MACRO     (MACROS[s])
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Every address is written once in order first, so that later reads
    // are all checked, and then the accesses are random.
    always @(posedge clk) begin
      if (pending) begin
        reads <= reads + 1;
        if (rdata !== expected) begin
          errors++;
          $error("shape %0d (%0d x %0d) cycle %0d: read %h, expected %h", s, D, W, cycle, rdata,
                 expected);
        end
      end

      pending <= en && !we && written[addr];
      expected <= model[addr];
      if (en && we) begin
        model[addr] <= wdata;
        written[addr] <= 1'b1;
      end

      if (cycle < D) begin
        en <= 1'b1;
        we <= 1'b1;
        addr <= AW'(cycle);
      end else begin
        en <= $urandom_range(0, 9) < 8;
        we <= $urandom_range(0, 9) < 3;
        addr <= AW'($urandom);
      end
      wdata <= W'({$urandom, $urandom});
    end

    assign checked[s] = reads;
  end

  // MACRO CONTENTS
  // The word of every address is compared with the macro cells directly, so
  // a wrong split between the two tag macros or a nonzero pad bit is found
  // even where the read path would hide it.
  task automatic check_cells();
    for (int a = 0; a < 512; a++) begin
      if (g_shape[0].u_ram.g_512x8.u_macro.mem[a] !== {1'b0, g_shape[0].model[a]}) begin
        errors++;
        $error("512 x 7: macro word %0d is %h", a, g_shape[0].u_ram.g_512x8.u_macro.mem[a]);
      end
      if (g_shape[1].u_ram.g_512x8.u_macro.mem[a] !== g_shape[1].model[a]) begin
        errors++;
        $error("512 x 8: macro word %0d is %h", a, g_shape[1].u_ram.g_512x8.u_macro.mem[a]);
      end
    end
    for (int a = 0; a < 64; a++) begin
      if ({g_shape[2].u_ram.g_64x46.u_high.mem[a], g_shape[2].u_ram.g_64x46.u_low.mem[a]}
          !== {1'b0, g_shape[2].model[a]}) begin
        errors++;
        $error("64 x 45: macro word %0d is %h %h", a, g_shape[2].u_ram.g_64x46.u_high.mem[a],
               g_shape[2].u_ram.g_64x46.u_low.mem[a]);
      end
      if ({g_shape[3].u_ram.g_64x46.u_high.mem[a], g_shape[3].u_ram.g_64x46.u_low.mem[a]}
          !== g_shape[3].model[a]) begin
        errors++;
        $error("64 x 46: macro word %0d is %h %h", a, g_shape[3].u_ram.g_64x46.u_high.mem[a],
               g_shape[3].u_ram.g_64x46.u_low.mem[a]);
      end
      if ({g_shape[4].u_ram.g_64x22.g_col_macros[1].u_macro.mem[a],
           g_shape[4].u_ram.g_64x22.g_col_macros[0].u_macro.mem[a]} !== g_shape[4].model[a]) begin
        errors++;
        $error("64 x 44: macro word %0d differs", a);
      end
    end
    for (int a = 0; a < 512; a++) begin
      if (g_shape[5].u_ram.g_flops.mem[a] !== g_shape[5].model[a]) begin
        errors++;
        $error("512 x 7 in flops: word %0d is %h", a, g_shape[5].u_ram.g_flops.mem[a]);
      end
    end
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    repeat (cycles) @(posedge clk);

    // Let the last accesses land before the cells are read.
    @(negedge clk);
    force g_shape[0].en = 1'b0;
    force g_shape[1].en = 1'b0;
    force g_shape[2].en = 1'b0;
    force g_shape[3].en = 1'b0;
    force g_shape[4].en = 1'b0;
    force g_shape[5].en = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_cells();

    for (int s = 0; s < SHAPES; s++) begin
      $display("shape %0d: %0d x %0d, %0d reads checked", s, DEPTHS[s], WIDTHS[s], checked[s]);
      if (checked[s] < MIN_READS) begin
        errors++;
        $error("shape %0d: only %0d reads checked", s, checked[s]);
      end
    end
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
