"""Reference model of the Rebec-GNSS correlator baseband."""
