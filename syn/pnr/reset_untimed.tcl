# The reset port fans out to every flop with no buffer until placement has
# repaired the design, so its recovery and removal checks are left out of the
# floorplan and placement repairs. They are timed again from clock tree
# synthesis on.
set_false_path -from [get_ports rst_n]
