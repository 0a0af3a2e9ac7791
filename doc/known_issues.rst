Known issues
============

This list holds every failing test, missed target and feature not yet built,
each with a line and its reason.
