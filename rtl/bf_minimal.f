+define+BF_MINIMAL
-f rtl/bf_default.f
