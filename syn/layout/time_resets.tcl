# Time recovery and removal again, now that placement has buffered the reset net.
unset_path_exceptions -to [all_registers -async_pins]
