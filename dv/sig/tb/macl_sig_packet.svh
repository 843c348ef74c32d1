// ============================================================================
// macl_sig_packet.svh
// Payload packet as beats with idle gaps
// ============================================================================

// A packet as beats on the port. gap[b] idle cycles come before beat b.
class macl_sig_packet;
  bit          [     TAG_W-1:0]      tag;
  logic        [BEAT_BYTES-1:0][7:0] data[$];
  logic        [BEAT_BYTES-1:0]      keep[$];
  int unsigned                       gap [$];

  function new(bit [TAG_W-1:0] tag);
    this.tag = tag;
  endfunction

  function int beats();
    return data.size();
  endfunction

  function void add_beat(logic [BEAT_BYTES-1:0][7:0] d, logic [BEAT_BYTES-1:0] k,
                         int unsigned idle = 0);
    data.push_back(d);
    keep.push_back(k);
    gap.push_back(idle);
  endfunction

  // Full beats and a last beat with a contiguous keep. A length that fills
  // its last beat gets an extra empty last beat when empty_last is set.
  function void from_bytes(byte unsigned bytes[$], bit empty_last = 0);
    logic [BEAT_BYTES-1:0][7:0] d;
    logic [BEAT_BYTES-1:0]      k;
    int                         n;

    n = bytes.size();
    for (int b = 0; b * BEAT_BYTES < n || b == 0; b++) begin
      d = '0;
      k = '0;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (b * BEAT_BYTES + i < n) begin
          d[i] = bytes[b*BEAT_BYTES+i];
          k[i] = 1'b1;
        end
      end
      add_beat(d, k);
    end
    if (empty_last && n > 0 && n % BEAT_BYTES == 0) add_beat('0, '0);
  endfunction
endclass
