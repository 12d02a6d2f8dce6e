[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL uvl_table_pkg.sv uvl_pkg.sv uvl_access_regs.sv uvl_access_formal.sv --top uvl_access_formal
prep -flatten -top uvl_access_formal

[files]
../../rtl/uvl_table_pkg.sv
../../rtl/uvl_pkg.sv
../../rtl/uvl_access_regs.sv
uvl_access_formal.sv
