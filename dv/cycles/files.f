-F ../tb/files.f
fetch_monitor.sv
itcm_dma.sv
