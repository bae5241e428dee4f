// ebt_port_tb_pkg: frame record of the port unit test.
// Function: one Ethernet frame (bytes without FCS, MAC error flag) with the core cycles at
//           which its first and last beat were offered.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_port_tb_pkg;

  class port_frame;
    int unsigned       id;
    logic        [7:0] bytes   [$];
    bit                err;
    longint            t_start;
    longint            t_end;
  endclass

endpackage
