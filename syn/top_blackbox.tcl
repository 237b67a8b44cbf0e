# OpenSTA and OpenROAD read no parameter value on an instance, so the slice black box
# drops SETS. The slice netlist it stands for is synthesized with the same SETS.
setparam -unset SETS t:lgn_slice
