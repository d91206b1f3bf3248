# Run from the top folder: sby -f -d build/mutants/eqy/slave_idle dv/mutants/eqy/slave_idle_read.sby

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . hii_pkg.sv hii_axi_pkg.sv hii_sys_slave_pkg.sv hii_sys_slave_addr.sv hii_sys_slave_rd.sv hii_sys_slave_wr.sv hii_sys_slave.sv slave_idle_read.sv --top slave_idle_read
prep -top slave_idle_read

[files]
rtl/hii_assert.svh
rtl/hii_pkg.sv
rtl/hii_axi_pkg.sv
rtl/hii_sys_slave_pkg.sv
rtl/hii_sys_slave_addr.sv
rtl/hii_sys_slave_rd.sv
rtl/hii_sys_slave_wr.sv
rtl/hii_sys_slave.sv
dv/mutants/eqy/slave_idle_read.sv
