# An input may change right after the clock edge at the port, so every
# flip-flop that an input reaches needs about the clock tree's insertion delay
# (up to 270 ps at WC) in hold buffers. The platform's hold buffers, which its
# dont-use list covers, are released for the repair, and the cap on inserted
# buffers is raised from 20% of the instances.
rename repair_timing_helper flow_repair_timing_helper

proc repair_timing_helper {args} {
  unset_dont_use [get_lib_cells */HB*xp67_ASAP7_75t_R]
  flow_repair_timing_helper -max_buffer_percent 100 {*}$args
}
