# Reset timing after placement

# Time the recovery and removal checks again, now that placement has buffered the synchronized reset
set sta_recovery_removal_checks_enabled 1
unset_path_exceptions -to [all_registers -async_pins]
