+define+BF_NO_IPV6
-f rtl/bf_default.f
