-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/spm/spm.f
-f rtl/dma/dma.f
-f rtl/cp/cp.f
-f rtl/wsd/wsd.f
-f rtl/bsch/bsch.f
-f rtl/awin/awin.f
-f rtl/mac/mac.f
-f rtl/acc/acc.f
-f rtl/vpp/vpp.f
-f rtl/ras/ras.f
-f rtl/top/top.f
