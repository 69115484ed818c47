+define+BF_NO_ACL
-f rtl/bf_default.f
