export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
export BF_REGISTERED_INPUTS = mem_key_init_done tpc_key_epoch
