# Clock tree settings of hlv_table

# Keep the clock leaves small
# With fewer than 200 sinks the clock tree builder does no sink clustering and
# ends its H-tree at leaves of up to 15 sinks, which here spread 25 fF macro
# clock pins along a long resistive wire. A fanout limit of eight ends the tree
# at leaves of five sinks. The limit stays in the flow's constraints, so later
# repair also buffers the few data nets of more than eight loads.
set_max_fanout 8 [current_design]
