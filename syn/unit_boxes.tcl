# UNIT TOPS
# Each unit top is emptied but keeps its ports and its place in the hierarchy.
# Yosys then keeps the logic that drives it, and OpenROAD links the netlist
# without a LEF view of the unit.
foreach unit $::env(UNIT_BOXES) {
  blackbox "$unit\$*"
  setattr -mod -unset blackbox "=$unit\$*"
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
