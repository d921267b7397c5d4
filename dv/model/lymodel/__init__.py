"""Bit-exact transaction model of Longyan-LDPC."""
