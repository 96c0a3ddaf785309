`verilator_config

// Registers are kept even where nothing reads them, so that a mutant that leaves one unread
// builds the same model class as the design and its bench is still served from ccache.
public_flat_rd -module "nhn_*" -var "*_q"
