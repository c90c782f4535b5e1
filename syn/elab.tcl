yosys -import

set top $::env(ELAB_TOP)
set filelist $::env(ELAB_FILELIST)
set out $::env(ELAB_DIR)

# macros as blackboxes from their Liberty views
foreach lib $::env(ELAB_LIBS) {
  read_liberty -lib $lib
}

# unpacked arrays stay flops, so a RAM that is not a macro shows up as flops
read_slang --top $top --keep-hierarchy --no-implicit-memories --ignore-assertions -f $filelist
hierarchy -check -top $top

# every RAM is a macro
select -assert-none t:\$mem t:\$mem_v2 t:\$memrd t:\$memrd_v2 t:\$memwr t:\$memwr_v2

# loops (the frontend turns an incomplete always_comb into one), latches,
# conflicting drivers, used nets without a driver and initial values
check -assert -nolatches -noinit -initdrv

flatten

# the frontend ties undriven bits to x through buffers, which opt_clean
# turns into direct connections
design -save elaborated
opt_clean
delete t:*
write_json -noscopeinfo $out/nets.json
design -load elaborated

# run the merging passes of synthesis, then keep only the flops of the
# triplicated registers
opt -full
opt_merge -share_all
opt_clean
check -assert
tee -q -o $out/stat.txt stat
select -set tmr_flops w:*copy_q %ci1:+\[Q\] t:\$*dff* %i
delete t:* @tmr_flops %d
write_json -noscopeinfo $out/tmr.json
