# Warm cycles of lgn_slice_fv with the tag and replacement RAMs as flops
memory_map lgn_slice_fv/u_slice.u_tag_pipe.u_tag_ram.g_flops.mem_q lgn_slice_fv/u_slice.u_tag_pipe.u_repl.u_ram.g_flops.mem_q
sim -clock clk_i -n 12 -w

# Symbolic start
# The RAM rows and the occupancy flops lose the values of the sweep. After async2sync the
# occupancy register is the flop behind the reset mux, so it is found from occ_q.
setattr -unset init lgn_slice_fv/w:u_slice.u_tag_pipe.u_tag_ram.g_flops.mem_q* lgn_slice_fv/w:u_slice.u_tag_pipe.u_repl.u_ram.g_flops.mem_q*
setattr -unset init lgn_slice_fv/w:u_slice.u_tag_pipe.u_repl.u_part.occ_q %ci2:+$mux[A,B,Y] lgn_slice_fv/a:init %i
