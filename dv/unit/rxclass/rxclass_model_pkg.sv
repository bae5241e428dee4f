// rxclass_model_pkg: software Toeplitz hash and classification reference of the rxclass test.
// Function: the Toeplitz hash written bit by bit from the receive-side scaling specification
//           (Microsoft, "Receive-Side Scaling", section "RSS Hashing Functions"), the
//           verification key and test vectors of its section "Verifying the RSS Hash
//           Calculation", the filter set index fold of the unit's documentation, and a
//           filter table model with the classification rules of the specification.
// Latency:  none (package).
// Handshakes: none (package).
package rxclass_model_pkg;

  import ebt_pkg::*;

  typedef byte unsigned bytes_t[$];

  // Verification key of the specification, bytes 0..39.
  localparam byte unsigned RSS_VERIFY_KEY[40] = '{
    8'h6d,
    8'h5a,
    8'h56,
    8'hda,
    8'h25,
    8'h5b,
    8'h0e,
    8'hc2,
    8'h41,
    8'h67,
    8'h25,
    8'h3d,
    8'h43,
    8'ha3,
    8'h8f,
    8'hb0,
    8'hd0,
    8'hca,
    8'h2b,
    8'hcb,
    8'hae,
    8'h7b,
    8'h30,
    8'hb4,
    8'h77,
    8'hcb,
    8'h2d,
    8'ha3,
    8'h80,
    8'h30,
    8'hf2,
    8'h0c,
    8'h6a,
    8'h42,
    8'hb7,
    8'h3b,
    8'hbe,
    8'hac,
    8'h01,
    8'hfa
  };

  // Toeplitz: for every set bit of the input (most significant bit of byte 0 first), XOR
  // the 32 key bits starting at that bit position into the result.
  function automatic int unsigned toeplitz(byte unsigned key[40], bytes_t in_bytes);
    int unsigned result;
    int unsigned window;
    int          next_bit;
    result   = 0;
    window   = {key[0], key[1], key[2], key[3]};
    next_bit = 32;
    foreach (in_bytes[i]) begin
      for (int b = 7; b >= 0; b--) begin
        if (in_bytes[i][b]) result ^= window;
        window = (window << 1) | ((next_bit < 320) ? key[next_bit/8][7-(next_bit%8)] : 0);
        next_bit++;
      end
    end
    return result;
  endfunction

  // Hash input of a header record: source address, destination address, then source and
  // destination ports for TCP and UDP datagrams that are not fragments.
  function automatic bytes_t hash_input(ebt_rx_hdr_t h, output ebt_hash_type_e t);
    bytes_t b;
    bit     l4;
    l4 = !h.fragment && ((h.l4_type == L4_TCP) || (h.l4_type == L4_UDP));
    t  = HASH_NONE;
    if (h.l3_type == L3_IPV4) begin
      for (int i = 3; i >= 0; i--) b.push_back(byte'(h.src_ip >> (8 * i)));
      for (int i = 3; i >= 0; i--) b.push_back(byte'(h.dst_ip >> (8 * i)));
      t = !l4 ? HASH_IPV4 : ((h.l4_type == L4_TCP) ? HASH_IPV4_TCP : HASH_IPV4_UDP);
    end else if (h.l3_type == L3_IPV6) begin
      for (int i = 15; i >= 0; i--) b.push_back(byte'(h.src_ip >> (8 * i)));
      for (int i = 15; i >= 0; i--) b.push_back(byte'(h.dst_ip >> (8 * i)));
      t = !l4 ? HASH_IPV6 : ((h.l4_type == L4_TCP) ? HASH_IPV6_TCP : HASH_IPV6_UDP);
    end
    if ((t != HASH_NONE) && l4) begin
      b.push_back(byte'(h.src_port >> 8));
      b.push_back(byte'(h.src_port));
      b.push_back(byte'(h.dst_port >> 8));
      b.push_back(byte'(h.dst_port));
    end
    return b;
  endfunction

  // Set index of a MAC: bit i of the MAC (bit 0 the least significant of the 48-bit
  // number) is XORed into bit (i mod set_w) of the index.
  function automatic int unsigned set_of(logic [47:0] mac, int set_w);
    int unsigned s;
    s = 0;
    for (int i = 0; i < 48; i++) s ^= int'(mac[i]) << (i % set_w);
    return s;
  endfunction

endpackage
