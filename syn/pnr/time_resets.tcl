# The reset nets are buffered by now, so their paths are timed from here to sign-off.
unset_path_exceptions -from [get_ports {rst_n ref_rst_n}]
