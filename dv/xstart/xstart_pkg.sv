// Shared state of the start-from-unknown checks.
package xstart_pkg;

  bit checking = 1'b0;  // set once rst_ni and trst_ni are released
  int unsigned shown_findings = 30;  // +xstart_show=N shows more
  int unsigned findings = 0;
  int unsigned data_unknown = 0;  // reset flops of listed data registers, counted only
  int unsigned unreset_unknown = 0;  // unreset flops unknown at the tally, counted only
  event tally;

  // Reset registers that hold data qualified by a valid bit, one name a line with its reason
  string data_registers[$];

  function automatic void read_data_registers(string path);
    int fd;
    string line;
    string name;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", path);
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", name) == 1) data_registers.push_back({name, "["});
    end
    $fclose(fd);
  endfunction

  function automatic bit is_data(string path);
    foreach (data_registers[index]) begin
      string name = data_registers[index];
      for (int start = 0; start + name.len() <= path.len(); start++) begin
        if (path.substr(start, start + name.len() - 1) == name) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void report(string where, string what);
    findings++;
    if (findings <= shown_findings) $display("X %0t %s: %s", $time, where, what);
  endfunction

endpackage
