// SECDED encoder and decoder test

module tb_secded;

  localparam int DataWidth = 32;
  localparam int CodeWidth = 39;
  localparam int RandomWords = 300;
  localparam int DoubleWords = 12;

  string test_name;
  int seed;
  int errors;
  int checks;

  logic [DataWidth-1:0] data_in;
  logic [CodeWidth-1:0] codeword;
  logic [CodeWidth-1:0] received;
  logic [DataWidth-1:0] data_out;
  logic corrected;
  logic uncorrectable;

  ool_secded_enc u_enc (
      .data    (data_in),
      .codeword(codeword)
  );

  ool_secded_dec u_dec (
      .codeword     (received),
      .data         (data_out),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // Reference code: data columns are the weight-three vectors of seven bits in
  // combination order, without {0,1,2}, {3,4,5} and {0,3,6}
  logic [6:0] column[DataWidth];

  function automatic logic [6:0] reference_check(logic [DataWidth-1:0] value);
    logic [6:0] check = '0;
    for (int i = 0; i < DataWidth; i++) begin
      if (value[i]) check ^= column[i];
    end
    return check;
  endfunction

  task automatic build_columns();
    int index = 0;
    for (int a = 0; a < 7; a++) begin
      for (int b = a + 1; b < 7; b++) begin
        for (int c = b + 1; c < 7; c++) begin
          logic [6:0] vector = 7'(1 << a) | 7'(1 << b) | 7'(1 << c);
          if (vector != 7'h07 && vector != 7'h38 && vector != 7'h49) begin
            column[index] = vector;
            index++;
          end
        end
      end
    end
    if (index != DataWidth) $fatal(1, "reference table has %0d columns", index);
  endtask

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic check_word(logic [DataWidth-1:0] value, logic [CodeWidth-1:0] flips,
                            int expected_kind);
    data_in = value;
    #1;
    if (flips == 0 && codeword != {reference_check(value), value}) begin
      fail($sformatf("encoder gave %h for %h", codeword, value));
    end
    received = codeword ^ flips;
    #1;
    checks++;
    case (expected_kind)
      0:
      if (data_out != value || corrected || uncorrectable) fail($sformatf("clean word %h", value));
      1:
      if (data_out != value || !corrected || uncorrectable) begin
        fail($sformatf(
             "single error %h in %h: out %h c%0d u%0d",
             flips,
             value,
             data_out,
             corrected,
             uncorrectable
             ));
      end
      default:
      if (!uncorrectable || corrected) begin
        fail($sformatf("double error %h in %h not flagged", flips, value));
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lib_secded";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_columns();

    // Clean and single-bit errors on random words
    $display("single-bit errors on %0d words", RandomWords);
    for (int word = 0; word < RandomWords; word++) begin
      automatic logic [DataWidth-1:0] value = (word == 0) ? '0 : (word == 1) ? '1 : $urandom;
      check_word(value, '0, 0);
      for (int position = 0; position < CodeWidth; position++) begin
        check_word(value, CodeWidth'(1) << position, 1);
      end
    end

    // Every double-bit error on a sample of words
    $display("double-bit errors on %0d words", DoubleWords);
    for (int word = 0; word < DoubleWords; word++) begin
      automatic logic [DataWidth-1:0] value = $urandom;
      for (int first = 0; first < CodeWidth; first++) begin
        for (int second = first + 1; second < CodeWidth; second++) begin
          check_word(value, (CodeWidth'(1) << first) | (CodeWidth'(1) << second), 2);
        end
      end
    end

    $display("%0d words checked, %0d mismatches", checks, errors);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d mismatches", test_name, errors);
    $finish;
  end

  // Watchdog
  initial begin
    #10_000_000;
    $error("watchdog expired");
    $display("FAIL %s: watchdog", test_name);
    $finish;
  end

endmodule
