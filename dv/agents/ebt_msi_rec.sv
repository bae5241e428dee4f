// ebt_msi_rec: one MSI write captured on the AXI port.
class ebt_msi_rec;
  int            func;
  int            vector;
  bit     [31:0] data;
  longint        cycle;
endclass
