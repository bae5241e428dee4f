// ebt_axi_listener: observer of the AXI memory agent; monitors and the host driver extend it
// to see accepted addresses, written data and responses, in handshake order.
virtual class ebt_axi_listener;
  virtual function void on_ar(ebt_axi_txn t);
  endfunction
  virtual function void on_aw(ebt_axi_txn t);
  endfunction
  // Write data matched to its address and applied to memory (before the response).
  virtual function void on_w_done(ebt_axi_txn t);
  endfunction
  virtual function void on_b(ebt_axi_txn t);
  endfunction
  virtual function void on_r(ebt_axi_txn t, int beat, bit [1:0] resp);
  endfunction
endclass
