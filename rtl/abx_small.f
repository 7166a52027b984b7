+define+ABX_BUILD_SMALL
-f rtl/abx_common.f
