Ebbtide-NIC
===========

Specification and design documents of the Ebbtide-NIC datapath.

.. toctree::
   :maxdepth: 1

   architecture
   interfaces
   host_interface
   registers
   integration
   common_cells
   unit_regs
   unit_fm
   unit_qm
   unit_dfetch
   unit_txsched
   unit_txdma
   unit_csum
   unit_txoff
   unit_txoff_sav
   unit_port
   unit_rxparse
   unit_rxclass
   unit_rxbuf
   unit_rxdma
   unit_cmpl
   unit_axi
   unit_stats
   implementation
   verification
   testplan
