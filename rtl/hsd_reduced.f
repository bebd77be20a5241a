+define+HSD_REDUCED_BUILD
-f rtl/hsd.f
