// Upsets of the core's parity-protected register files.
module tb_reg_upset;

  function automatic int unsigned bits();
    return 0;
  endfunction

  function automatic string flip(int unsigned n);
    return $sformatf("no register bit %0d", n);
  endfunction

endmodule
