// ============================================================================
// tb_sig_sbox_check.sv
// Every S-box input against two reference tables
// ============================================================================

module tb_sig_sbox_check (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  import "DPI-C" function int macl_sig_sbox_ref(input int value);

  typedef logic [255:0][7:0] table_t;

  logic [7:0] data_in;
  logic [7:0] data_out;

  macl_sig_sbox u_dut (
      .data_i(data_in),
      .data_o(data_out)
  );

  // --------------------------------------------------------------------------
  // Reference from the field definition
  // --------------------------------------------------------------------------
  // Antilog and log tables of GF(2^8) modulo 0x11B for the generator 3, the
  // inverse as antilog[255 - log], then the affine map bit by bit.
  function automatic table_t field_table();
    int unsigned antilog   [255];
    int unsigned log       [256];
    int unsigned power;
    int unsigned inverse;
    int unsigned bit_value;
    table_t      result;

    power = 1;
    for (int i = 0; i < 255; i++) begin
      antilog[i] = power;
      log[power] = i;
      power      = power ^ (power << 1);
      if (power >= 256) power = power ^ 'h11b;
    end

    for (int value = 0; value < 256; value++) begin
      inverse = (value == 0) ? 0 : antilog[(255-log[value])%255];
      for (int i = 0; i < 8; i++) begin
        bit_value = (inverse >> i) ^ (inverse >> ((i + 4) % 8)) ^ (inverse >> ((i + 5) % 8))
                  ^ (inverse >> ((i + 6) % 8)) ^ (inverse >> ((i + 7) % 8)) ^ ('h63 >> i);
        result[value][i] = bit_value[0];
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Sweep
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  task automatic check_references(table_t expected);
    // Entries of FIPS 197, Figure 7
    if (expected[8'h00] !== 8'h63 || expected[8'h01] !== 8'h7c || expected[8'h53] !== 8'hed
        || expected[8'hc5] !== 8'ha6 || expected[8'hff] !== 8'h16) begin
      errors++;
      $display("ERROR S-box reference differs from FIPS 197");
    end
    for (int value = 0; value < 256; value++) begin
      if (expected[value] !== 8'(macl_sig_sbox_ref(value))) begin
        errors++;
        $display("ERROR S-box references disagree at %h: %h and %h", 8'(value), expected[value],
                 8'(macl_sig_sbox_ref(value)));
      end
    end
  endtask

  initial begin
    table_t expected;
    string  test;
    done_o  = 1'b0;
    data_in = '0;
    if (!$value$plusargs("TEST=%s", test)) test = "";

    if (test == "sbox") begin
      expected = field_table();
      check_references(expected);
      for (int value = 0; value < 256; value++) begin
        @(negedge clk_i);
        data_in = 8'(value);
        @(posedge clk_i);
        checks++;
        if (data_out !== expected[value]) begin
          errors++;
          $display("ERROR S-box %h gives %h, expected %h", data_in, data_out, expected[value]);
        end
      end
    end

    done_o = 1'b1;
  end

  assign errors_o = errors;
  assign checks_o = checks;

endmodule
