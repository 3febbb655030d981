// hard decoder bit-flip core
+incdir+rtl/hd
rtl/hd/erf_hd_core_select.v
rtl/hd/erf_hd_core_flip.v
rtl/hd/erf_hd_core_merge.v
rtl/hd/erf_hd_core_synd.v
rtl/hd/erf_hd_core_count.v
rtl/hd/erf_hd_core_ctrl.v
rtl/hd/erf_hd_core.v
