// Soft-error injection into the SRAM models and register files of the top.
module tb_upset;
endmodule
