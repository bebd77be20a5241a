`verilator_config

// one class for each merge step size and for the list advance, shared by all levels
no_inline -module "hsd_kbest_step"
no_inline -module "hsd_list_advance"
