# Flow hook before floorplan: the virtual port clock follows the clock tree
align_virtual_clocks -follow
