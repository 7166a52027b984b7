+define+ABX_BUILD_WIDE
-f rtl/abx_common.f
