export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export BF_REGISTERED_INPUTS = tree_nh_result_c25* host_nh_result_c25* acl_nh_result_c25*
