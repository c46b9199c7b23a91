rtl/policy/ang_policy_pkg.sv
rtl/policy/ang_policy_page_cache.sv
rtl/policy/ang_policy_policy_cache.sv
rtl/policy/ang_policy_walker.sv
rtl/policy/ang_policy_pending.sv
rtl/policy/ang_policy.sv
