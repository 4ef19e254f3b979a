`verilator_config

// The testbench reads any signal but writes only the top level's inputs and the RAM models'
// storage. All logic behind a signal that VPI may write is evaluated again at every step of the
// model, and with every signal writable that made the top level several times slower.
public_flat_rd -module "*" -var "*"
public_flat_rw -module "shn_hnf_tb" -var "*"
public_flat_rw -module "shn_ram_sp" -var "mem"
public_flat_rw -module "shn_ram_1r1w" -var "mem"

// The reset tests hold the synchronizer's capture and stages through an edge, as when rst_ni moves
// inside a setup or recovery window. VPI may force only a signal that is writable and forceable.
public_flat_rw -module "shn_rst_sync" -var "held_q"
public_flat_rw -module "shn_rst_sync" -var "sync_q"
forceable -module "shn_rst_sync" -var "held_q"
forceable -module "shn_rst_sync" -var "sync_q"
