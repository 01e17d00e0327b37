`verilator_config
// glint_link_monitor needs no waiver of its own: its observation nets
// (u_credit.credits_q, error_strobes, u_counters.cycle_q) are all read by the
// RTL, and the shared file's reset waiver covers its assertions.
