${MR_ROOT}/dv/checkers/mr_lane_counters_chk.sv
