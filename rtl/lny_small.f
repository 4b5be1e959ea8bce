+define+LNY_BUILD_SMALL
-f rtl/lny_large.f
