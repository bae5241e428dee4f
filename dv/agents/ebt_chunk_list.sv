// ebt_chunk_list: host buffer chunks (address and size log2) owned by one TX packet until
// its completion is consumed.
class ebt_chunk_list;
  bit [63:0] a [$];
  int        lg[$];
endclass
