# The registers beyond the ports share the unit's clock tree, so the port clock follows the tree.
# The flow's own switch for this does not reach the steps, which clear variables that are not
# theirs, and the setting is kept in the design from the floorplan on.
align_virtual_clocks -follow
