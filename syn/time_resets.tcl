# Reset recovery and removal, timed once placement has buffered the reset net
unset_path_exceptions -from [get_ports rst_ni]
puts "rst_ni is timed from here on"
