# Constraints for synthesis, ahead of placement
source [file join [file dirname [info script]] lbs_top.sdc]

# The reset trees are built only at placement, so a recovery check now would time one gate
# driving every register. Those checks are left to the layout run, which reads lbs_top.sdc alone.
set_false_path -to [all_registers -async_pins]
