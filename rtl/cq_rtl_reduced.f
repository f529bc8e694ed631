// Decoder RTL, reduced build for proofs and fast tests

+define+CQ_REDUCED
-F cq_rtl.f
