# Roanne-BDM

Roanne-BDM is a 16-carrier MF-TDMA return-link burst demodulator and 5G NR base-graph-2 LDPC decoder.

## Test command

```
make lint test elab
```
