+define+AW_TB_GLS
dv/gls/aw_gls_xcheck.sv
dv/gls/aw_gls_bind.sv
