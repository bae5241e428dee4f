// ebt_csum_tap: frame sink of the csum_example test; records the frames of port 0.
class ebt_csum_tap extends ebt_frame_sink;
  ebt_test_csum_example t;

  function new(ebt_test_csum_example tt);
    t = tt;
  endfunction

  virtual function void put_tx_frame(ebt_frame f);
    t.seen.push_back(f.data);
  endfunction
endclass
