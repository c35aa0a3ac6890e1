TESTS += ingress ingress_large
ingress_TOP          := dmsn_ingress
ingress_DIR          := dv/unit/ingress
ingress_MODULE       := test_ingress
ingress_FILES        := dv/unit/ingress/files.f
# The small-build run starts from unknown values, so that a flop that relies
# on its initial value or a read past the end of an array shows as X. The
# large-build run starts from random values.
ingress_START        := unknown
ingress_large_TOP    := dmsn_ingress
ingress_large_DIR    := dv/unit/ingress
ingress_large_MODULE := test_ingress
ingress_large_FILES  := dv/unit/ingress/files_large.f
