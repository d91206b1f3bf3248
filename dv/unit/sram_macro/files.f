-F ../sram/files.f
