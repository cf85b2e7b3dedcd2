`verilator_config

// the testbench reaches the top's ports only, so the netlist's own nets stay private and are optimized
public_flat_rw -module "icu_top" -var "clk"
public_flat_rw -module "icu_top" -var "rst_n"
public_flat_rw -module "icu_top" -var "s_apb_*"
public_flat_rw -module "icu_top" -var "m_axi_*"
public_flat_rw -module "icu_top" -var "irq"
