+define+BZ_SIZE_LAYOUT
-f rtl/bz_home.f
