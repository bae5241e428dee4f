// ebt_axi_err_rule: error injection rule of the AXI memory agent. A read beat or a write
// burst that overlaps [lo, hi) gets resp (SLVERR or DECERR); beat >= 0 limits it to that
// beat index of a read burst; count > 0 limits the number of bursts it hits.
class ebt_axi_err_rule;
  bit        is_write;
  bit [63:0] lo;
  bit [63:0] hi;
  bit [ 1:0] resp;
  int        beat;
  int        count;
  int        hits;

  function new(bit w, bit [63:0] l, bit [63:0] h, bit [1:0] r, int b = -1, int c = -1);
    is_write = w;
    lo       = l;
    hi       = h;
    resp     = r;
    beat     = b;
    count    = c;
    hits     = 0;
  endfunction

  function bit overlaps(bit [63:0] a, int unsigned n);
    return (a < hi) && (a + 64'(n) > lo);
  endfunction
endclass
