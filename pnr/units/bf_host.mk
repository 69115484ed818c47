export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export BF_REGISTERED_INPUTS = key_host_token_c1* key_host_req_c1*
