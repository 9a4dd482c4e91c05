# Open failures

No failure is open.
