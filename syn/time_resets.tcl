# Take back the constraint file's exception on the asynchronous reset pins, so that recovery and
# removal are timed and repaired from clock tree synthesis on.
unset_path_exceptions -to [all_registers -async_pins]
