-f dv/checkers/pv_checkers.f
dv/tb/pv_top_cov.sv
