clm_resp_nav.sv
clm_resp.sv
