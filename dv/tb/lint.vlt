`verilator_config
// Class properties are written by class methods, which Verilator does not count as drivers
lint_off -rule UNDRIVEN -file "*dv/model/hii_iss.sv"
// The model takes fields out of whole instruction bytes, words and wide sums
lint_off -rule UNUSEDSIGNAL -file "*dv/model/hii_iss.sv"
// Packages are named for their contents, files for the deliverable
lint_off -rule DECLFILENAME -file "*dv/model/hii_iss.sv"
lint_off -rule DECLFILENAME -file "*dv/tb/tb_image_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/tb/tb_random_pkg.sv"
// The shared package holds constants that a testbench does not all use
lint_off -rule UNUSEDPARAM -file "*rtl/hii_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hii_pkg.sv"
// The simulator orders the core's hold network as one loop, which is slower but exact (reported to the design)
lint_off -rule UNOPTFLAT -file "*rtl/hii_core.sv"
// The register upsets of tb_reg_upset flip stored configuration bits in place
lint_off -rule MULTIDRIVEN -file "*rtl/hii_mpu.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/hii_intc.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/hii_xmem.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/hii_icache.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/hii_err_unit.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/hii_dmem_scrub.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/hii_dbg.sv"
