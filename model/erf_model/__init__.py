"""Suhl-ERF reference model."""
