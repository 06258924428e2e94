clm_lmac.sv
