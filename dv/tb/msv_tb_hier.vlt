`verilator_config
// Lane modules take their lane index as a port, so every lane of a stage shares one block
hier_block -module "msv_gram_lane"
hier_block -module "msv_hh_lane"
hier_block -module "msv_dcsec_lane"
hier_block -module "msv_dcvec_lane"
hier_block -module "msv_dc_lane_ops"
hier_block -module "msv_back_lane"
