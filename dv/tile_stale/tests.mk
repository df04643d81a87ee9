# A fourth pending sync while the full hit buffer drops sync markers
