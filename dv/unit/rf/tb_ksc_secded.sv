// SECDED encoder and decoder testbench

module tb_ksc_secded;

  import ksc_pkg::*;

  localparam int unsigned Words = 2000;
  localparam int unsigned DoublesPerWord = 8;

  logic [DataW-1:0] enc_data;
  logic [EccW-1:0] enc_code;
  logic [EccW-1:0] dec_code;
  logic [DataW-1:0] dec_data;
  logic dec_single;
  logic dec_double;
  int errors;
  int checks;

  ksc_secded_enc u_enc (
    .data_i(enc_data),
    .code_o(enc_code)
  );

  ksc_secded_dec u_dec (
    .code_i      (dec_code),
    .data_o      (dec_data),
    .err_single_o(dec_single),
    .err_double_o(dec_double)
  );

  // Column of data bit j: the j-th seven-bit value of weight three, in increasing order
  function automatic logic [EccCheckW-1:0] column(input int j);
    int found;
    found = 0;
    for (int v = 0; v < 128; v++) begin
      if ($countones(v) == 3) begin
        if (found == j) return EccCheckW'(v);
        found++;
      end
    end
    return '0;
  endfunction

  // Encode by summing the columns of the set data bits
  function automatic logic [EccW-1:0] encode(input logic [DataW-1:0] data);
    logic [EccCheckW-1:0] check;
    check = '0;
    for (int j = 0; j < DataW; j++) begin
      if (data[j]) check ^= column(j);
    end
    return {check, data};
  endfunction

  // Compare the decoder outputs with what the code promises
  task automatic expect_decode(input logic [EccW-1:0] code, input logic [DataW-1:0] data,
                               input logic single, input logic double, input string what);
    dec_code = code;
    #1;
    checks++;
    if ((dec_single !== single) || (dec_double !== double) || (!double && (dec_data !== data))) begin
      $error("%s: code %h gave data %h single %b double %b, expected %h %b %b", what, code,
             dec_data, dec_single, dec_double, data, single, double);
      errors++;
    end
  endtask

  initial begin
    logic [DataW-1:0] data;
    logic [EccW-1:0] code;
    int first;
    int second;
    errors = 0;
    checks = 0;

    // Check every column is distinct and of weight three
    for (int j = 0; j < DataW; j++) begin
      for (int k = 0; k < j; k++) begin
        if (column(j) == column(k)) $fatal(1, "columns %0d and %0d equal", j, k);
      end
    end

    // Encode, then flip every single bit and random pairs
    for (int w = 0; w < Words; w++) begin
      data = (w < 2) ? {DataW{w[0]}} : $urandom();
      enc_data = data;
      #1;
      code = encode(data);
      checks++;
      if (enc_code !== code) begin
        $error("encode %h gave %h, expected %h", data, enc_code, code);
        errors++;
      end
      expect_decode(code, data, 1'b0, 1'b0, "clean");
      for (int i = 0; i < EccW; i++) begin
        expect_decode(code ^ (EccW'(1) << i), data, 1'b1, 1'b0, $sformatf("single bit %0d", i));
      end
      for (int d = 0; d < DoublesPerWord; d++) begin
        first  = $urandom_range(0, EccW - 1);
        second = (first + $urandom_range(1, EccW - 1)) % EccW;
        expect_decode(code ^ (EccW'(1) << first) ^ (EccW'(1) << second), data, 1'b0, 1'b1,
                      $sformatf("bits %0d and %0d", first, second));
      end
      if ((w + 1) % 500 == 0) $display("secded: %0d words, %0d checks", w + 1, checks);
    end

    if (errors != 0) $fatal(1, "tb_ksc_secded: %0d mismatches in %0d checks", errors, checks);
    $display("tb_ksc_secded: PASS (%0d checks)", checks);
    $finish;
  end

endmodule
