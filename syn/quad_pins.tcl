# The pin placer would put the clock port anywhere along the box of its net, which on the quad's die
# was the far corner from the tree's root. The root sits beside the right side of the block of cells
# that the macro placer leaves in the lower left, so the port goes on the right edge next to it.
set_io_pin_constraint -pin_names i_clk -region right:70-100
