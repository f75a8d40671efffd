# Equivalence of mutant M12

# Read the unchanged unit with its submodules as black boxes
plugin -i slang
read_slang gold/bsm_pkg.sv gold/bsm_fetch_pkg.sv gold/bsm_ram_1rw_model.sv gold/bsm_ram_1rw.sv gold/bsm_predecode.sv gold/bsm_fetch_queue.sv gold/bsm_fetch_ftq.sv gold/bsm_fetch_ras.sv gold/bsm_fetch_update_queue.sv gold/bsm_fetch_btb.sv gold/bsm_ram_1r1w_model.sv gold/bsm_ram_1r1w.sv gold/bsm_fetch_gshare.sv gold/bsm_fetch_slots.sv gold/bsm_fetch_request.sv gold/bsm_fetch_block.sv gold/bsm_fetch_train.sv gold/bsm_fetch.sv  --top bsm_fetch --blackboxed-module bsm_fetch_btb --blackboxed-module bsm_fetch_gshare --blackboxed-module bsm_fetch_block --blackboxed-module bsm_fetch_ras --blackboxed-module bsm_fetch_ftq --blackboxed-module bsm_fetch_queue --blackboxed-module bsm_fetch_train --blackboxed-module bsm_fetch_slots --blackboxed-module bsm_fetch_request
prep -top bsm_fetch
async2sync
rename bsm_fetch gold
design -stash gold

# Read the mutated unit
read_slang gate/bsm_pkg.sv gate/bsm_fetch_pkg.sv gate/bsm_ram_1rw_model.sv gate/bsm_ram_1rw.sv gate/bsm_predecode.sv gate/bsm_fetch_queue.sv gate/bsm_fetch_ftq.sv gate/bsm_fetch_ras.sv gate/bsm_fetch_update_queue.sv gate/bsm_fetch_btb.sv gate/bsm_ram_1r1w_model.sv gate/bsm_ram_1r1w.sv gate/bsm_fetch_gshare.sv gate/bsm_fetch_slots.sv gate/bsm_fetch_request.sv gate/bsm_fetch_block.sv gate/bsm_fetch_train.sv gate/bsm_fetch.sv  --top bsm_fetch --blackboxed-module bsm_fetch_btb --blackboxed-module bsm_fetch_gshare --blackboxed-module bsm_fetch_block --blackboxed-module bsm_fetch_ras --blackboxed-module bsm_fetch_ftq --blackboxed-module bsm_fetch_queue --blackboxed-module bsm_fetch_train --blackboxed-module bsm_fetch_slots --blackboxed-module bsm_fetch_request
prep -top bsm_fetch
async2sync
rename bsm_fetch gate
design -stash gate

# Pair the nets by name and prove every pair
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct
equiv_status -assert
