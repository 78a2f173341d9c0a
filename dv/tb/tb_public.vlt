// ============================================================================
// tb_public.vlt : nets between units read by the testbench
// ============================================================================

`verilator_config

public_flat_rd -module "hy_tbr_top" -var "tile_end_valid"
public_flat_rd -module "hy_tbr_top" -var "tile_end"
public_flat_rd -module "hy_tbr_top" -var "buf_free_valid"
public_flat_rd -module "hy_tbr_top" -var "buf_free_id"
public_flat_rd -module "hy_tbr_top" -var "retire_valid"
public_flat_rd -module "hy_tbr_top" -var "col_rd_valid"
public_flat_rd -module "hy_tbr_top" -var "col_rd_grant"
