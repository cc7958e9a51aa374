# Eight partitions for the top with its large units boxed: the buses between the boxes,
# the admission's registers, the outputs and a few small ones. The stage bus alone
# would otherwise give one partition per bit, over 200,000 of them, and a single
# partition of everything crashed the partition step.
[partition pzl_top]
merge /u_core\.(stage_bus|parser_in|parser_out|digest_phv|ring|ctrl_ret|ctrl_req).*/
merge /u_core\.u_ingress\..*/
merge /o_.*/
