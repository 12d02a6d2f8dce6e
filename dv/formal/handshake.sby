[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL uvl_sync.sv uvl_handshake.sv uvl_handshake_formal.sv --top uvl_handshake_formal
read_verilog -formal uvl_handshake_formal_clocks.v
prep -flatten -top uvl_handshake_formal_clocks

[files]
../../rtl/wrap/uvl_sync.sv
../../rtl/wrap/uvl_handshake.sv
uvl_handshake_formal.sv
uvl_handshake_formal_clocks.v
