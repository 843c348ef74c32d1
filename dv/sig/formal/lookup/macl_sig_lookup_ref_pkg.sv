// ============================================================================
// macl_sig_lookup_ref_pkg.sv
// Reference hash, index and match functions for lookup checkers
// ============================================================================

package macl_sig_lookup_ref_pkg;

  import macl_sig_pkg::*;

  localparam logic [31:0] CRC_A_POLY = 32'hEDB88320;
  localparam logic [31:0] CRC_B_POLY = 32'h82F63B78;
  localparam int unsigned MAX_KEY_BYTES = 16;

  typedef logic [MAX_KEY_BYTES-1:0][7:0] key_t;

  // --------------------------------------------------------------------------
  // AES S-box, FIPS 197 Figure 7, row by row
  // --------------------------------------------------------------------------
  typedef logic [7:0] sbox_t[256];

  // verilog_format: off
  localparam sbox_t SBOX = '{
      8'h63, 8'h7c, 8'h77, 8'h7b, 8'hf2, 8'h6b, 8'h6f, 8'hc5, 8'h30, 8'h01, 8'h67, 8'h2b, 8'hfe, 8'hd7, 8'hab, 8'h76,
      8'hca, 8'h82, 8'hc9, 8'h7d, 8'hfa, 8'h59, 8'h47, 8'hf0, 8'had, 8'hd4, 8'ha2, 8'haf, 8'h9c, 8'ha4, 8'h72, 8'hc0,
      8'hb7, 8'hfd, 8'h93, 8'h26, 8'h36, 8'h3f, 8'hf7, 8'hcc, 8'h34, 8'ha5, 8'he5, 8'hf1, 8'h71, 8'hd8, 8'h31, 8'h15,
      8'h04, 8'hc7, 8'h23, 8'hc3, 8'h18, 8'h96, 8'h05, 8'h9a, 8'h07, 8'h12, 8'h80, 8'he2, 8'heb, 8'h27, 8'hb2, 8'h75,
      8'h09, 8'h83, 8'h2c, 8'h1a, 8'h1b, 8'h6e, 8'h5a, 8'ha0, 8'h52, 8'h3b, 8'hd6, 8'hb3, 8'h29, 8'he3, 8'h2f, 8'h84,
      8'h53, 8'hd1, 8'h00, 8'hed, 8'h20, 8'hfc, 8'hb1, 8'h5b, 8'h6a, 8'hcb, 8'hbe, 8'h39, 8'h4a, 8'h4c, 8'h58, 8'hcf,
      8'hd0, 8'hef, 8'haa, 8'hfb, 8'h43, 8'h4d, 8'h33, 8'h85, 8'h45, 8'hf9, 8'h02, 8'h7f, 8'h50, 8'h3c, 8'h9f, 8'ha8,
      8'h51, 8'ha3, 8'h40, 8'h8f, 8'h92, 8'h9d, 8'h38, 8'hf5, 8'hbc, 8'hb6, 8'hda, 8'h21, 8'h10, 8'hff, 8'hf3, 8'hd2,
      8'hcd, 8'h0c, 8'h13, 8'hec, 8'h5f, 8'h97, 8'h44, 8'h17, 8'hc4, 8'ha7, 8'h7e, 8'h3d, 8'h64, 8'h5d, 8'h19, 8'h73,
      8'h60, 8'h81, 8'h4f, 8'hdc, 8'h22, 8'h2a, 8'h90, 8'h88, 8'h46, 8'hee, 8'hb8, 8'h14, 8'hde, 8'h5e, 8'h0b, 8'hdb,
      8'he0, 8'h32, 8'h3a, 8'h0a, 8'h49, 8'h06, 8'h24, 8'h5c, 8'hc2, 8'hd3, 8'hac, 8'h62, 8'h91, 8'h95, 8'he4, 8'h79,
      8'he7, 8'hc8, 8'h37, 8'h6d, 8'h8d, 8'hd5, 8'h4e, 8'ha9, 8'h6c, 8'h56, 8'hf4, 8'hea, 8'h65, 8'h7a, 8'hae, 8'h08,
      8'hba, 8'h78, 8'h25, 8'h2e, 8'h1c, 8'ha6, 8'hb4, 8'hc6, 8'he8, 8'hdd, 8'h74, 8'h1f, 8'h4b, 8'hbd, 8'h8b, 8'h8a,
      8'h70, 8'h3e, 8'hb5, 8'h66, 8'h48, 8'h03, 8'hf6, 8'h0e, 8'h61, 8'h35, 8'h57, 8'hb9, 8'h86, 8'hc1, 8'h1d, 8'h9e,
      8'he1, 8'hf8, 8'h98, 8'h11, 8'h69, 8'hd9, 8'h8e, 8'h94, 8'h9b, 8'h1e, 8'h87, 8'he9, 8'hce, 8'h55, 8'h28, 8'hdf,
      8'h8c, 8'ha1, 8'h89, 8'h0d, 8'hbf, 8'he6, 8'h42, 8'h68, 8'h41, 8'h99, 8'h2d, 8'h0f, 8'hb0, 8'h54, 8'hbb, 8'h16
  };
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Hash
  // --------------------------------------------------------------------------
  // Bitwise reflected CRC-32 over key[0] to key[length-1], key[0] first
  function automatic logic [31:0] ref_crc(key_t key, int unsigned length, logic [31:0] poly);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    for (int unsigned i = 0; i < MAX_KEY_BYTES; i++) begin
      if (i < length) begin
        crc = crc ^ {24'h0, key[i]};
        for (int unsigned b = 0; b < 8; b++) begin
          crc = (crc >> 1) ^ (poly & {32{crc[0]}});
        end
      end
    end
    return crc ^ 32'hFFFFFFFF;
  endfunction

  function automatic logic [7:0] ref_times2(logic [7:0] value);
    return value[7] ? ({value[6:0], 1'b0} ^ 8'h1B) : {value[6:0], 1'b0};
  endfunction

  function automatic logic [7:0] ref_times3(logic [7:0] value);
    return ref_times2(value) ^ value;
  endfunction

  function automatic logic [31:0] ref_sub_word(logic [31:0] x);
    logic [3:0][7:0] s;
    for (int unsigned i = 0; i < 4; i++) begin
      s[i] = SBOX[x[8*i+:8]];
    end
    return s;
  endfunction

  // AES MixColumns of the column {s3, s2, s1, s0}
  function automatic logic [31:0] ref_mix_columns(logic [31:0] x);
    logic [3:0][7:0] s;
    logic [3:0][7:0] t;
    s    = x;
    t[0] = ref_times2(s[0]) ^ ref_times3(s[1]) ^ s[2] ^ s[3];
    t[1] = s[0] ^ ref_times2(s[1]) ^ ref_times3(s[2]) ^ s[3];
    t[2] = s[0] ^ s[1] ^ ref_times2(s[2]) ^ ref_times3(s[3]);
    t[3] = ref_times3(s[0]) ^ s[1] ^ s[2] ^ ref_times2(s[3]);
    return t;
  endfunction

  // S-box, MixColumns, S-box
  function automatic logic [31:0] ref_mix(logic [31:0] x);
    return ref_sub_word(ref_mix_columns(ref_sub_word(x)));
  endfunction

  function automatic macl_sig_hash_t ref_hash(key_t key, int unsigned length,
                                              logic [SEED_W-1:0] seed);
    macl_sig_hash_t hash;
    hash.ha = ref_mix(ref_crc(key, length, CRC_A_POLY) ^ seed[31:0]);
    hash.hb = ref_mix(ref_crc(key, length, CRC_B_POLY) ^ seed[63:32]);
    return hash;
  endfunction

  // --------------------------------------------------------------------------
  // Index
  // --------------------------------------------------------------------------
  function automatic logic [31:0] ref_bucket(logic [31:0] ha, int unsigned buckets);
    return (buckets > 1) ? (ha >> (32 - $clog2(buckets))) : 32'h0;
  endfunction

  // v wraps at 16 bits
  function automatic logic [15:0] ref_index_v(macl_sig_hash_t hash, logic [PILOT_W-1:0] pilot);
    logic [15:0] f1;
    logic [15:0] f2;
    logic [15:0] d0;
    logic [15:0] d1;
    f1 = hash.ha[15:0];
    f2 = hash.hb[15:0] | 16'h1;
    d0 = {8'h0, pilot[7:0]};
    d1 = {8'h0, pilot[15:8]};
    return f1 + d0 * f2 + 16'd256 * d1;
  endfunction

  // The product of v and the count is exact
  function automatic logic [31:0] ref_index(macl_sig_hash_t hash, logic [PILOT_W-1:0] pilot,
                                            logic [SIZE_W-1:0] count);
    logic [SIZE_W+15:0] product;
    product = {{SIZE_W{1'b0}}, ref_index_v(hash, pilot)} * {16'h0, count};
    return 32'(product >> 16);
  endfunction

  // --------------------------------------------------------------------------
  // Match
  // --------------------------------------------------------------------------
  // Entry byte B[i] meets the window byte i places before the lane's own
  function automatic logic ref_match(logic [HIST_BYTES+SIG_MAX_BYTES-1:0][7:0] window,
                                     int unsigned lane, macl_sig_entry_t entry,
                                     logic [SIG_LEN_W-1:0] avail);
    logic equal;
    equal = 1'b1;
    for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
      if (i < 32'(entry.length) && window[HIST_BYTES+lane-i] != entry.bytes[i]) begin
        equal = 1'b0;
      end
    end
    return equal && (entry.length <= avail);
  endfunction

  // Readback clears the bytes at and above the class's longest signature
  function automatic macl_sig_entry_t ref_readback(macl_sig_entry_t entry, int unsigned cls);
    macl_sig_entry_t result;
    result = entry;
    for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
      if (i >= class_max_len(cls)) result.bytes[i] = 8'h00;
    end
    return result;
  endfunction

endpackage
