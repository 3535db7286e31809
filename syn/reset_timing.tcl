# Reset timing from clock tree synthesis on

# Placement has buffered the reset net by now, so the false path of the SDC
# is dropped and the reset's recovery and removal checks are repaired and
# reported with the data paths at both corners.
unset_path_exceptions -from [get_ports rst_ni]
