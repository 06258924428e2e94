[tasks]
bound
cts

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL clm_pkg.sv clm_resp_nav.sv clm_resp.sv clm_resp_prf.sv --top clm_resp
bound: chformal -assert -remove c:*cts_nav_idle*
cts: chformal -assert -remove c:*response_bound*
prep -top clm_resp

[files]
rtl/pkg/clm_pkg.sv
rtl/resp/clm_resp_nav.sv
rtl/resp/clm_resp.sv
dv/formal/clm_resp_prf.sv
