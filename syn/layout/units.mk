# ============================================================================
# units.mk : top modules and parameters of layout units
# ============================================================================

# A unit NAME not listed here is dmsn_NAME at its default parameters

# Channel 1 read port: no ring path, six ID bits
LAYOUT_TOP_axi_read1        := dmsn_axi_read
LAYOUT_PARAMETERS_axi_read1 := CHANNEL=1
