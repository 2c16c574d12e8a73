# Reset timing from clock tree synthesis on

# Take back the false path of the reset input, which the constraints keep
# until placement has buffered the reset tree, so that recovery and removal
# are timed and repaired from here to sign-off.
puts "time_reset: timing rst_ni from here on"
unset_path_exceptions -from [get_ports rst_ni]
