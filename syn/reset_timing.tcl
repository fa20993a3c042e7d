# Reset timing after placement
# Placement has buffered rst_n by now, so we take back the false path that the constraints set on it
# before placement. From here on its paths are timed like those of any other input.
unset_path_exceptions -from [get_ports rst_n]
