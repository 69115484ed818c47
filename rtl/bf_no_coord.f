+define+BF_NO_COORD
-f rtl/bf_default.f
