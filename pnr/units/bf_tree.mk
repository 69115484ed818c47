export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
export BF_REGISTERED_INPUTS = key_tree_token_c1*
