# Repair has buffered the reset nets by now, so their pins are timed again
unset_path_exceptions -to [all_registers -async_pins]
