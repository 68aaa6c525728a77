+incdir+rtl/include
rtl/units/aw_csr_regs.v
rtl/units/aw_csr_ring.v
rtl/units/aw_csr_cring.v
rtl/units/aw_csr.v
dv/checkers/aw_csr_sva.sv
dv/checkers/aw_csr_bind.sv
dv/unit/csr/tb_aw_csr_ring.sv
