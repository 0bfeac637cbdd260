// =============================================================================
// hier_blocks.vlt : hierarchical blocks of the Verilator models
// =============================================================================

`verilator_config

// Every detector engine is the same module with the same parameters, so it is
// verilated and compiled once per model rather than once per instance, which
// made the full-size detector model several times larger.
hier_block -module "orm_bcjr_engine"

// Outside its own build an engine's outputs are taken to depend on all of its
// inputs within the clock, which closes false loops through the dispatch.
lint_off -rule UNOPTFLAT -file "*rtl/bcjr/*"
