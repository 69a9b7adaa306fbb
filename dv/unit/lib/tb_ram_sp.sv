// Single-port RAM test

module tb_ram_sp;

  localparam int Operations = 20000;

  string test_name;
  int seed;
  int errors;
  logic clk = 1'b0;

  always #1 clk = ~clk;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // One instance in flops and one per macro kind, tiled in depth and width
  for (genvar g = 0; g < 3; g++) begin : g_ram
    localparam int Depth = (g == 0) ? 64 : (g == 1) ? 5000 : 600;
    localparam int Width = (g == 0) ? 16 : (g == 1) ? 40 : 20;
    localparam int AddrWidth = $clog2(Depth);

    logic                 en;
    logic                 we;
    logic [AddrWidth-1:0] addr;
    logic [    Width-1:0] wdata;
    logic [    Width-1:0] rdata;
    logic [    Width-1:0] model         [Depth];
    logic                 written       [Depth];
    logic                 check_pending;
    logic [    Width-1:0] check_value;
    int                   reads;

    ool_ram_sp #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Compare read data one cycle after the read
    logic             compare = 1'b0;
    logic [Width-1:0] compare_value;

    always @(posedge clk) begin
      compare <= check_pending;
      compare_value <= check_value;
      if (compare) begin
        reads <= reads + 1;
        if (rdata !== compare_value) begin
          fail($sformatf("ram %0d: read %h, expected %h", g, rdata, compare_value));
        end
      end
    end

    task automatic operate(bit enable, bit write, int address, logic [Width-1:0] value);
      en    <= enable;
      we    <= write;
      addr  <= AddrWidth'(address);
      wdata <= value;
      check_pending <= enable && !write && written[address];
      check_value <= model[address];
      if (enable && write) begin
        model[address]   = value;
        written[address] = 1'b1;
      end
      @(posedge clk);
    endtask

    task automatic run();
      for (int i = 0; i < Depth; i++) written[i] = 1'b0;
      check_pending = 1'b0;
      reads = 0;

      // Fill a spread of addresses, then mix reads and writes
      for (int i = 0; i < Depth; i += 1 + (i % 3)) operate(1, 1, i, Width'({$urandom, $urandom}));
      for (int i = 0; i < Operations; i++) begin
        automatic int address = $urandom_range(Depth - 1);
        automatic int kind = $urandom_range(9);
        operate(kind != 0, kind < 4, address, Width'({$urandom, $urandom}));
      end
      operate(0, 0, 0, '0);
      operate(0, 0, 0, '0);
    endtask
  end

  // Flip a stored bit through the macro model and read it back
  task automatic inject_errors();
    int address;
    int bit_position;
    logic [39:0] value;
    for (int trial = 0; trial < 20; trial++) begin
      // Row 1, column 1 of the 2048x39 tiling holds bit 39 of addresses 2048..4095
      address = 2048 + $urandom_range(2047);
      value   = {$urandom, $urandom};
      g_ram[1].operate(1, 1, address, value);
      g_ram[1].operate(0, 0, 0, '0);
      bit_position = (trial % 2 == 0) ? $urandom_range(38) : 39;
      if (bit_position < 39) begin
        g_ram[1].u_dut.g_macro.g_row[1].g_column[0].g_cell.u_macro.flip_bits(
            11'(address - 2048), 39'(1) << bit_position);
      end else begin
        g_ram[1].u_dut.g_macro.g_row[1].g_column[1].g_cell.u_macro.flip_bits(11'(address - 2048),
                                                                             39'(1));
      end
      g_ram[1].model[address] = value ^ (40'(1) << bit_position);
      g_ram[1].operate(1, 0, address, '0);
      g_ram[1].operate(0, 0, 0, '0);
    end
    g_ram[1].operate(0, 0, 0, '0);
    $display("bit-error injection: 20 words read back with their flipped bit");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lib_ram_sp";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      g_ram[0].run();
      g_ram[1].run();
      g_ram[2].run();
    join
    $display("reads checked: %0d flops, %0d on 2048x39, %0d on 256x32", g_ram[0].reads,
             g_ram[1].reads, g_ram[2].reads);
    if (g_ram[1].reads < Operations / 3) fail("too few reads checked");
    inject_errors();
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #1_000_000;
    $error("watchdog expired");
    $finish;
  end

endmodule
