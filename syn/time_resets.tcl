# Reset paths, cut before placement, are timed from here on
unset_path_exceptions -from [get_ports {i_rst_n i_sleep_rst_n}]
