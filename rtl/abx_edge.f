+define+ABX_BUILD_EDGE
-f rtl/abx_common.f
