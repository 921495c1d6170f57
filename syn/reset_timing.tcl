# Reset timing from the clock tree on

# The placement steps have buffered the reset net by now, so recovery and
# removal at every register are timed from here to sign-off.
unset_path_exceptions -to [all_registers -async_pins]
