[gold]
plugin -i slang
read_slang gold/bsm_pkg.sv gold/bsm_bypass.sv --top bsm_bypass
prep -top bsm_bypass

[gate]
plugin -i slang
read_slang gate/bsm_pkg.sv gate/bsm_bypass.sv --top bsm_bypass
prep -top bsm_bypass

[strategy sat]
use sat
depth 5
