# Time the reset from clock tree synthesis on

# The constraints cut rst_ni until placement has built its buffers. From here
# on its recovery and removal checks count like any other path.
unset_path_exceptions -from [get_ports rst_ni]
