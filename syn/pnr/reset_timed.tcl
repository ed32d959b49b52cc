# Reset recovery and removal timed again, now that the reset net is buffered
unset_path_exceptions -from [get_ports rst_n]
