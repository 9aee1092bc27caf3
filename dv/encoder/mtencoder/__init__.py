"""Checks of the encoder against an integer ONNX graph and a floating-point network."""
