clm_pkg.sv
