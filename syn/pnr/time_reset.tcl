# the reset is buffered from placement on, so from here it is timed like any
# other input and the synthesis exception no longer applies
unset_path_exceptions -from [get_ports rst_n]
