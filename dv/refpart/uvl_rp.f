rtl/wrap/uvl_sync.sv
dv/refpart/uvl_rp_pkg.sv
dv/refpart/uvl_rp_mds.sv
dv/refpart/uvl_rp_regfile.sv
dv/refpart/uvl_rp_alu.sv
dv/refpart/uvl_rp_decode.sv
dv/refpart/uvl_rp_fetch.sv
dv/refpart/uvl_rp_mpu.sv
dv/refpart/uvl_rp_csr.sv
dv/refpart/uvl_rp_lsu.sv
dv/refpart/uvl_rp_core.sv
dv/refpart/uvl_rp_bridge.sv
dv/refpart/uvl_rp_timer.sv
dv/refpart/uvl_rp_crc.sv
dv/refpart/uvl_rp_irq.sv
dv/refpart/uvl_rp_dma.sv
dv/refpart/uvl_rp_periph.sv
dv/refpart/uvl_rp_busif.sv
dv/refpart/uvl_rp_top.sv
