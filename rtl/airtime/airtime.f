clm_airtime_rate.sv
clm_airtime_div.sv
clm_airtime.sv
