# Refill and grant decision: a grant goes to an up path whose refilled
# tokens are zero or more and the most of the up paths, ties to the lowest
# path, and a path is eligible exactly when it is up with tokens of zero or
# more
# Package sizes (four paths, 29-bit tokens, 18-bit stamps), with any stored
# tokens, rates, stamps, time and burst, and stages enabled in any pattern.
# The grant is taken only with some path eligible, as the pipeline's grant
# condition requires. Lemmas bound the sums held in S3. Proved by
# k-induction at depth 2.
# Checker assertions: a_grant_legal, a_grant_eligible (tokens of zero or
# more; the path below the flow's count is not covered, since that rests on
# the stored rows), a_take_eligible, a_eligible_up_tokens

[options]
mode prove
depth 2
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang --top frb_fv_cc_grant_legal frb_cc_pkg.sv frb_cc_refill.sv frb_fv_cc_grant_legal.sv
prep -top frb_fv_cc_grant_legal

[files]
../rtl/cc/frb_cc_pkg.sv
../rtl/cc/frb_cc_refill.sv
frb_fv_cc_grant_legal.sv
