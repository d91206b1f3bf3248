-F ../tb/files.f
fetch_monitor.sv
