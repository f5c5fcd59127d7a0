rtl/replica/cg_replica_tap_pos.sv
rtl/replica/cg_replica_window.sv
rtl/replica/cg_replica.sv
