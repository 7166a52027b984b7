-f rtl/abx_common.f
