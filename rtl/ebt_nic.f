-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csum/csum.f
-f rtl/regs/regs.f
-f rtl/fm/fm.f
-f rtl/qm/qm.f
-f rtl/dfetch/dfetch.f
-f rtl/txsched/txsched.f
-f rtl/txdma/txdma.f
-f rtl/txoff/txoff.f
-f rtl/port/port.f
-f rtl/rxparse/rxparse.f
-f rtl/rxem/rxem.f
-f rtl/rxclass/rxclass.f
-f rtl/rxbuf/rxbuf.f
-f rtl/rxdma/rxdma.f
-f rtl/stats/stats.f
-f rtl/cmpl/cmpl.f
-f rtl/axi/axi.f
rtl/top/ebt_nic.sv
