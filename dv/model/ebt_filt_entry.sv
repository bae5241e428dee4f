// ebt_filt_entry: one MAC/VLAN filter entry the host added: destination MAC, optional VLAN
// match, and the bitmap of functions it delivers to.
class ebt_filt_entry;
  bit [47:0] mac;
  bit        match_vlan;
  bit [11:0] vid;
  bit [63:0] func_map;
endclass
