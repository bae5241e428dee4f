// ebt_toeplitz: the Toeplitz hash of receive-side scaling: for every set bit i of the input
// (most significant bit of byte 0 first) the 32 key bits starting at key bit i are XORed into
// the result. Input order: source address, destination address, source port, dest. port.
class ebt_toeplitz;
  static function bit [31:0] hash(const ref byte unsigned key[40], const ref byte unsigned in[$]);
    bit [319:0] k;
    bit [ 31:0] r;
    for (int i = 0; i < 40; i++) k[319-8*i-:8] = key[i];
    r = 0;
    for (int i = 0; i < in.size() * 8 && i + 32 <= 320; i++) begin
      if (in[i/8][7-(i%8)]) r ^= k[319-i-:32];
    end
    return r;
  endfunction

  // Known-answer check with the key and IPv4 tuple published with the RSS specification
  // (66.9.149.187:2794 -> 161.142.100.80:1766).
  static function bit self_test();
    byte unsigned key[40];
    byte unsigned in[$];
    bit [319:0] kv;
    bit [31:0] h3;
    bit [31:0] h4;
    kv = 320'h6d5a56da255b0ec24167253d43a38fb0d0ca2bcbae7b30b477cb2da38030f20c6a42b73bbeac01fa;
    for (int i = 0; i < 40; i++) key[i] = kv[319-8*i-:8];
    in = '{8'd66, 8'd9, 8'd149, 8'd187, 8'd161, 8'd142, 8'd100, 8'd80};
    h3 = hash(key, in);
    in.push_back(8'h0a);  // 2794
    in.push_back(8'hea);
    in.push_back(8'h06);  // 1766
    in.push_back(8'he6);
    h4 = hash(key, in);
    return (h3 == 32'h323e8fc2) && (h4 == 32'h51ccc178);
  endfunction
endclass
