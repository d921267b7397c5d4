# Time the reset from the clock tree on, now that placement has buffered its net
unset_path_exceptions -from [get_ports rst_n]
puts "ly_layout: reset port timed from here on"
