`verilator_config
// The units stay classes of their own, outside the testbench's large class, so a change to
// their RTL compiles again only their own files
no_inline -module "msv_cmd"
no_inline -module "msv_regs"
