+define+NSK_SMALL_BUILD
-f rtl/nsk_common.f
