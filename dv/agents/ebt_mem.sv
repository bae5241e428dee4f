// ebt_mem: sparse byte-addressed host memory shared by the AXI memory agent, the host
// driver and the scoreboard. Bytes never written read as a fixed fill pattern.
class ebt_mem;
  byte unsigned m[bit [63:0]];
  byte unsigned fill = 8'hA5;

  function byte unsigned rd8(bit [63:0] a);
    if (m.exists(a)) return m[a];
    return fill;
  endfunction

  function void wr8(bit [63:0] a, byte unsigned d);
    m[a] = d;
  endfunction

  function bit [63:0] rd_le(bit [63:0] a, int n);
    bit [63:0] v = 0;
    for (int i = n - 1; i >= 0; i--) v = (v << 8) | 64'(rd8(a + 64'(i)));
    return v;
  endfunction

  function void wr_le(bit [63:0] a, bit [63:0] v, int n);
    for (int i = 0; i < n; i++) wr8(a + 64'(i), v[8*i+:8]);
  endfunction

  function void wr_bytes(bit [63:0] a, byte unsigned d[$]);
    foreach (d[i]) wr8(a + 64'(i), d[i]);
  endfunction

  function void rd_bytes(bit [63:0] a, int n, ref byte unsigned d[$]);
    d = {};
    for (int i = 0; i < n; i++) d.push_back(rd8(a + 64'(i)));
  endfunction

  function bit [127:0] rd128(bit [63:0] a);
    bit [127:0] v = 0;
    for (int i = 15; i >= 0; i--) v = (v << 8) | 128'(rd8(a + 64'(i)));
    return v;
  endfunction

  function void wr128(bit [63:0] a, bit [127:0] v);
    for (int i = 0; i < 16; i++) wr8(a + 64'(i), v[8*i+:8]);
  endfunction
endclass
