# Bensheim-IOCU

## Known issues
