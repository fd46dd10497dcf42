`verilator_config
// Testbench models keep their bookkeeping in blocking variables updated on the clock
lint_off -rule BLKSEQ -file "*dv/tb/*"
// Declaration values keep the testbench's own state out of the random initial values
lint_off -rule PROCASSINIT -file "*dv/tb/*"
// Generators passed by ref and int indices count as unused, and msi_data is not built yet
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
// The watchdog samples rst_ni on the clock while the port models reset asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/tb/hf_tb_top.sv"
// Keep the eight host slices in one class of their own. Inlined, each slice's code was
// written into the root class again, and the root was the largest compile of the model.
no_inline -module "hf_host"
