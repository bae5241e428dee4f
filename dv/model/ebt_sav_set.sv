// ebt_sav_set: the model's copy of one function's source address check, as the PF programs
// it (SAV_CTRL, SAV_MAC_LO/HI[i], SAV_VLAN[i] of the register map), and the rule of "Source
// address check" of the inter-unit interfaces page: with the check enabled, a frame's source
// MAC must equal a valid MAC entry and its outer VLAN ID after insertion a valid VLAN entry;
// an untagged frame passes only with untagged allowed.
class ebt_sav_set;
  bit        enable;
  bit        untagged_ok;
  bit [47:0] mac         [ ebt_pkg::SAV_MACS];
  bit        mac_valid   [ ebt_pkg::SAV_MACS];
  bit [11:0] vid         [ebt_pkg::SAV_VLANS];
  bit        vid_valid   [ebt_pkg::SAV_VLANS];

  function new();
    enable      = 0;
    untagged_ok = 0;
    foreach (mac[i]) begin
      mac[i]       = '0;
      mac_valid[i] = 0;
    end
    foreach (vid[i]) begin
      vid[i]       = '0;
      vid_valid[i] = 0;
    end
  endfunction

  // pkt as in host memory; the outer tag is the inserted one when vlan_ins is set.
  function bit allowed(const ref byte unsigned pkt[$], input ebt_pkt_info p,
                       ebt_pkg::ebt_tx_desc_t d0);
    bit [47:0] smac;
    bit mac_ok;
    bit [11:0] outer;
    bit has_tag;
    if (!enable) return 1;
    if (pkt.size() < 12) return 0;
    smac   = {pkt[6], pkt[7], pkt[8], pkt[9], pkt[10], pkt[11]};
    mac_ok = 0;
    foreach (mac[i]) if (mac_valid[i] && mac[i] == smac) mac_ok = 1;
    if (!mac_ok) return 0;
    has_tag = d0.vlan_ins || (p.nvlan > 0);
    outer   = d0.vlan_ins ? d0.vlan_tci[11:0] : p.outer_tci[11:0];
    if (!has_tag) return untagged_ok;
    foreach (vid[i]) if (vid_valid[i] && vid[i] == outer) return 1;
    return 0;
  endfunction
endclass
