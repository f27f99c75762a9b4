# Every instance in the top is a unit, and each stays a module of its own so
# that cells and paths can be read per unit.
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/c:u_* %M
