+define+HSD_RX8_BUILD
-f rtl/hsd.f
