-f rtl/nsk_common.f
