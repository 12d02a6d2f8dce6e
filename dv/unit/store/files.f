rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_store_secded.sv
rtl/uvl_store_read.sv
rtl/uvl_store_table.sv
rtl/uvl_store_topup.sv
rtl/uvl_store_stream.sv
rtl/uvl_store.sv
rtl/check/uvl_store_check.sv
rtl/check/uvl_store_table_check.sv
rtl/check/uvl_store_stream_check.sv
dv/unit/store/tb_store.sv
