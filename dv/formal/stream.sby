# Stream path of uvl_store and the unpacker of uvl_decomp with free inputs:
# the read engine and its SECDED decoder, the stream reader and four-word
# buffer, and the unpacker, at the design's own sizes. Every word read for a
# stream since the last flush is handed out once and in order, and every
# slice injected from it carries its bits in order. Proved by k-induction at
# depth 8, so every property holds in every reachable cycle.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL uvl_table_pkg.sv uvl_pkg.sv uvl_store_secded.sv uvl_store_read.sv uvl_store_stream.sv uvl_decomp.sv uvl_stream_formal.sv --top uvl_stream_formal
prep -flatten -top uvl_stream_formal

[files]
../../rtl/uvl_table_pkg.sv
../../rtl/uvl_pkg.sv
../../rtl/uvl_store_secded.sv
../../rtl/uvl_store_read.sv
../../rtl/uvl_store_stream.sv
../../rtl/uvl_decomp.sv
uvl_stream_formal.sv
