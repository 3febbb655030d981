// common blocks under their elaboration top
-f rtl/common/erf_common.f
dv/unit/common/erf_common_top.v
