# the two banks in one partition and the ring, bank select, dependency and liveness in
# another, rather than one partition per register bit
[partition *]
merge /(bank_r|o_cfg0|o_cfg1)/
merge /(ring_r|o_ring|active_r|o_active|dependency_r|o_dependency|live_r|o_live)/
