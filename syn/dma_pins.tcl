# Port constraints of the DMA unit

# Keep the command ports, the clear and the reset at the middle of the top
# edge, above the gap between the read and write halves. Each of them
# reaches all eleven channel blocks within the cycle, and the setup times of
# the block inputs leave the parent only about 420 to 450 ps for that wire.
set_io_pin_constraint -region top:150-220 -pin_names {
  rst_n clear cmd_valid cmd_target cmd_channel* cmd_base* cmd_row_bytes* cmd_rows* cmd_stride*
}
