`verilator_config
// Core handshakes read by the busy-fraction and abort tests.
public_flat_rw -module "gsk_core" -var "busy_o"
public_flat_rw -module "gsk_core" -var "task_ready_o"
public_flat_rw -module "gsk_core" -var "result_valid_o"
