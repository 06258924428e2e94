"""Crestone-LMAC transaction-level reference model"""
